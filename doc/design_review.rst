Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and reported only faults
they could show. A second reading of the plan against the requirements added
the cases marked S. Each row gives the failing case, its severity, the fix
and the test or run that covers it. A covering test that fails is listed in
the known-issues list.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - One faulty SM sends four INs with its own bit and made-up cycle
       numbers just before the good INs become permanent. Each opens a
       compression process, the good points find none free, and every node
       sees a clique.
     - critical
     - A membership bit may have opened at most one live process. A
       synchronized CM compresses only INs of its current and next cycle.
       PCF VLs are policed per source.
     - ``compress/babbler``, ``compress/syncfilter``,
       ``cluster/babbling_sm``
   * - R2
     - A babbler on port 3 sends on port 5's RC VL and spends its policer
       credit, fills another node's TT slot, or forges an IN with another
       SM's bit so the real point is deduplicated away.
     - critical
     - Each VL entry names its ingress port, and a PCF VL the SM bit it may
       carry. Mismatches are dropped under their own reasons before quota,
       policer, slot or permanence queue.
     - ``top/errors``, ``top/spoofing``
   * - R3
     - SM1 to CM1 takes 18 us and CM1 to SM2 12 us with Dmax 26 us. The
       relayed CS reaches SM2 with a TC of 30 us and is dropped, so the
       cluster never cold-starts.
     - critical
     - A CS received by an SM or SC is checked against 2 Dmax. Every other
       PCF is checked against Dmax.
     - ``cluster/relayed_cs_two_hops``
   * - R4
     - A CM reset in mid-traffic integrates on a point whose cluster time is
       2^40 ns off and passes the wrong time on.
     - major
     - The cluster time is part of the compression key, and a synchronized
       node treats a PCF with another cluster time as out of window.
     - ``cluster/lying_cluster_time``
   * - R5
     - TT receive windows lived in the unbanked VL table, so rewriting one
       before a schedule swap drops frames on the old plan or the new.
     - major
     - Receive windows live in a slot-timing table banked with the
       schedules.
     - ``top/swap_window``
   * - R6
     - Cable and MAC delay never entered the transparent clock. SMs on
       0.5 us and 25 us cables have permanence points 24.5 us apart at the
       CM for clocks that agree.
     - critical
     - A per-port static-delay register is added to the TC at transmit. The
       link model only delays frames.
     - ``top/pcf_forward``, ``cluster/exp1``
   * - R7
     - SM1 times out first and sends CS. SM2 to SM4, still integrating,
       answer with CAs but only COLD_START aligns, so they stay in
       COLD_START forever.
     - critical
     - Answering a CS from INTEGRATE or COLD_START moves an SM to CA_WAIT,
       which aligns on the compressed CA and times out back. COLD_START also
       integrates on a compressed IN. Synchronized nodes ignore CS and CA.
     - ``protocol/sm_coldstart``, ``cluster/staggered_power_up``
   * - R8
     - The reference time of an engine PCF was a synchronized-clock point
       while egress added a free-running stamp, so every IN left with a TC
       near the difference of the two clocks.
     - major
     - Every dispatch time is on the free-running timer and is converted
       when the descriptor is made.
     - assertion in ``fl_protocol``, ``cluster/clock_offset_seconds``
   * - R9
     - A BE frame that ends 5 ns before an instant 100 ns after the
       correction point is still on the wire after a +175 ns step.
     - major
     - Corrections are steps at the correction point and land within 320 ns
       of it. A frame whose wire time meets that span adds Π to its guard
       band, and schedules keep instants out of the Π plus 320 ns after it.
     - ``top/guard_correction``, ``top/flood``
   * - R10
     - At a TT window's end eight ports start frames at once and every first
       word sits in bank 0, so the last reader starts 17 cycles late.
     - critical
     - Only prefetched frames start, the wire end is anchored at the
       first-beat handshake, start latency is part of the guard band, egress
       reads beat ingress writes, and the start bank rotates with the cell.
     - ``top/flood``, ``bufmgr/full_rate``
   * - R11
     - At a schedule swap all eight ports re-read entry 0 of the new bank and
       port 7 starts 27 cycles late.
     - major
     - While a swap is pending each port prefetches the other bank's first
       entry and frame.
     - ``top/swap_flood``
   * - R12
     - Back-to-back 60-byte frames at 27.2 Gb/s are one frame per cycle,
       more than the RAMs sustain.
     - major
     - The MAC contract bounds the rate, the staging FIFO covers the burst,
       and each per-frame step runs at one per cycle.
     - ``top/line_rate_min``, ``bufmgr/full_rate``
   * - R13
     - One compare-exchange level is about 1.4 ns at the slow corner, so two
       or three per stage fail timing.
     - major
     - One level per cycle, first as 15 pipeline stages, then on one bank
       (row K7). Since row K12 two levels a stage: a level of the fixed
       network is about 0.56 ns at WC in synthesis, against 1.02 ns for a
       level of the bank with its partner select.
     - ``compress/tco_min``, ``compress/sort_queue``, ``make synth``
   * - R14
     - Six cores for 32 cycles of 100 us are too slow for CI in one job.
     - minor
     - Experiments run as parallel jobs with the link model in C.
     - measured speed in the README
   * - R15
     - A port's BE flood fills its port quota, so its conforming RC is
       dropped.
     - major
     - Per-port quotas are kept per class.
     - ``top/quota``, ``top/flood``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A lying CM sends an IN with membership 0xFFFFFFFF and a wrong cluster
       time. Every SM ORs it into the asynchronous membership, counts 4
       against 32 and detects a clique.
     - critical
     - A MASTER_MASK register limits the bits a CM-kind PCF may carry, and
       the best point's bits are removed from the asynchronous membership
       before counting.
     - ``protocol/clique``, ``cluster/lying_cm``
   * - S2
     - SM1 to SM3 are reset together. SM0 and the CMs keep accepting
       one-member PCFs and stay in SYNC, while SM1 to SM3 can never
       integrate and the CMs ignore their CS.
     - major
     - A cycle whose best point has fewer than INT_THRESHOLD members counts
       towards sync loss, at every role.
     - ``protocol/sync_loss``, ``protocol/weak_loss_sm``,
       ``protocol/weak_loss_sc``, ``protocol/weak_loss_cm``,
       ``cluster/remnant``
   * - S3
     - Nodes that leave reset at different times send CAs with different
       cycle numbers and cluster times, so the CAs never compress together.
     - critical
     - Every CS and CA carries cycle 0 and cluster time 0, and alignment sets
       both to 0.
     - ``cluster/staggered_power_up``
   * - S4
     - A CM reset while the cluster runs relays a stray CS, enters
       COLD_START and has no way back, since synchronized SMs ignore CS.
     - major
     - A CM in COLD_START also compresses INs and integrates on its own
       compressed IN.
     - ``protocol/cm_coldstart``, ``protocol/cm_coldstart_in``,
       ``cluster/cm_rejoin``
   * - S5
     - A 48-bit policer TAT wraps after an idle VL has been silent for 3 s,
       and its next conforming frame is dropped.
     - major
     - The TAT is 64-bit whole ns, which does not wrap in service.
     - ``top/policer``, ``top/timer_carry``
   * - S6
     - A swap requested 50 ns before the boundary lets a BE frame that
       started under the old bank block the new bank's instant at 200 ns.
     - major
     - A request made in the last integration cycle of a cluster cycle
       waits one more cluster cycle, and a pending swap's first instant
       joins the guard band.
     - ``top/swap_late_request``

Review of the drop-count change
-------------------------------

Egress drops are counted when the buffer manager takes the dropped copy's
release, and a waiting per-link counter access holds back new release
offers. The change was reviewed in the same way, from the specification and
the unit contracts only.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - 192 one-cell TT frames to all eight ports age at one boundary. A VL
       at its cell quota of 1 gets a new frame 1,800 ns later. Its aged
       frame's cell is still charged, because its release waits in the
       queue, and the new frame is dropped (QUOTA) where the specification
       said the cells return at once.
     - major
     - The specification states that cells and charges return at the
       release take, with the bound after an aging sweep. The switch model
       holds them until its bound on the release takes and accepts either
       fate inside it.
     - ``top/return_vl_quota``, ``top/return_class_quota``,
       ``top/return_pool``, ``top/return_after_bound``
   * - C2
     - Software clears a link counter 447 cycles after an aging boundary
       and later reads counts of drops that happened before the clear.
     - minor
     - The specification states that a write clears what has been counted
       and that later counts, egress drops taken later included, count from
       zero, and that DROP is set when a drop is counted.
     - not covered (listed)
   * - C3
     - The configuration rule on CYCLE_LEN derived 1,920 cycles from 16-entry
       release queues and limited per-link accesses during the sweep, which
       no longer follows from the design.
     - minor
     - The rule is derived again from the 768-cycle sweep and the 2,048
       release takes, and the access limit is removed.
     - reading
   * - C4
     - The egress count delay was bounded only from the release take, which
       no port shows.
     - minor
     - The specification gives the bound from the boundary (2,048 takes,
       13 cycles per held access) and the order of takes.
     - ``top/link_drop_read``, ``top/link_drop_burst``


Review of the closure changes
-----------------------------

A reading of the landed RTL and tests found the first four rows. The
pacing, sorter and cold-start changes that fix them were then reviewed from
the specification alone, which gave the other rows.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - Every port receives 64-byte frames at the line rate into an output
       of its own. Each start waits (L + 27) byte times rounded up from the
       previous start, plus a cycle of rounding, so a busy port offers a
       frame every 29.6 to 31 cycles against 28.6 on the wire, and every
       queue grows until frames are dropped.
     - major
     - Starts are paced from a pacing point that carries its fraction and
       re-bases only after idle or a held start, with a step of L + 21 byte
       times. The MAC's first-beat hold sets the long-run rate.
     - ``top/line_rate_sustained``, ``top/throughput_fixed``
   * - K2
     - With pacing at exactly 0.8 ns per byte on the core's timer, a wire a
       few ppm faster than the timer makes the port fall behind (BYTE_TIME
       52,429 is 3.8 ppm long), so 64-byte traffic at the line rate is lost
       after about a second. A port pacing faster than its wire would build
       a lead in the MAC's FIFO that the guard band and the transparent
       clock do not see.
     - major
     - The transmit MAC takes a first beat only when its wire can begin the
       frame within 3 bytes. BYTE_TIME resets 200 ppm short of 0.8 ns and
       must not exceed the fastest wire's byte time nor fall more than
       400 ppm below the slowest wire's. G grows to eight
       cycles to cover the hold.
     - ``top/line_rate_sustained`` (MAC model with the hold and the deficit
       idle count, testbench timer 25 ppm slow)
   * - K3
     - A port with pacing at L + 24 is a fraction of a cycle behind the MAC
       when the deficit idle count shortens a gap, and the lane alignment
       turns that into 4 idle bytes (4 to 20 bytes per port over 24 frames
       of 65 to 67 bytes).
     - major
     - The pacing step is L + 21, the most the deficit idle count can
       shorten, so a busy port is never behind its MAC.
     - ``top/line_rate_sustained``
   * - K4
     - BYTE_TIME raised by 10 % with a 1,514-byte frame queued ahead of an
       instant. The guard span was taken at enqueue with the old value, the
       pacing step at the start with the new one, and the TT frame is held
       42 cycles and dropped (TT_LATE). A PERIOD above 2.4 ns would also
       leave the one-cycle W longer than 3 byte times.
     - minor
     - Configuration rules: BYTE_TIME changes only while every port is
       idle, and PERIOD is at most 2.4 ns.
     - reading
   * - K5
     - An SM alone in COLD_START restarts its CS timer when the registered
       compare fires, two cycles after the due time, so its CS frames are
       CS_PERIOD plus about 5 ns apart (3,005 ns for 3,000 ns).
     - minor
     - The CS timer starts at the entry CS dispatch point and advances by
       CS_PERIOD from the due time. The specification states the grid.
     - ``protocol/cs_period``, ``top/pcf_queue_full``
   * - K6
     - A fault in the carry out of the free-running timer's middle word
       (mutant M29) strikes 2.1 s after power-up, and the policer's TAT
       across that carry was never run.
     - major
     - A testbench backdoor presets the timer, and clock loads set the
       synchronized time, just below each word carry before traffic.
     - ``top/timer_carry`` (kills M29)
   * - K7
     - The sorter held all 15 levels in flops (18,270 bits, about 12 % of
       the design's flops) for at most four sorts per integration cycle.
     - minor
     - One level a cycle on one bank with a two-entry queue, ready to the
       process drain, and an early end by point count. The latency for four
       processes closing together fits the smallest Tco. Replaced in K12 by
       a network of two levels a stage.
     - ``compress/sort_queue``, ``compress/tco_min``, ``cmp_fta``,
       ``cmp_slots``, ``make synth-unit UNIT=compress``
   * - K8
     - With one sorting bank, processes that close together stay in their
       slots until the sorter takes them, and a record that needs a new
       process meanwhile is dropped (NO_PROCESS) where the specification
       frees the slot at the close (``compress/random_3``, P 26 ns).
     - major
     - A two-entry queue in front of the bank. With four processes of more
       than 16 points closing within a few cycles, the last still held its
       slot for up to 16 cycles (fixed in K12).
     - ``compress/random_3``, ``compress/sort_queue``
   * - K9
     - A preset of the free-running timer left the egress look-ahead copy of
       the timer stale for two cycles (assertion ``a_pace_ahead``).
     - minor
     - The egress pacing follows a preset of the timer.
     - ``top/timer_carry``
   * - K10
     - f = 1, P = 200 ns, 32 SMs, 30 points 398 ns after the first. The
       permanence queue releases them one a cycle, and the close waits only
       64 ns past the release lag, so the last points miss the close and
       open a second process with the same key.
     - minor
     - Fixed in K13.
     - ``compress/perm_burst``
   * - K11
     - Detailed routing of the forwarding unit (11,898 cells) grew about
       1 GB a minute past 12.9 GB. The platform's power grid joins the M1
       and M2 rails with a cut at almost every track (2.7 million cuts on a
       238 um die), and the router holds the shapes of every routed tile
       for a quarter of the die.
     - major
     - The rails are joined every 1.08 um (``syn/pnr_pdn.tcl``), about 6.6 MB
       per tile against 15 MB.
     - ``make pnr UNIT=forward`` (passes at 9.6 GB)
   * - K12
     - Four processes of 32 points close in consecutive cycles, and records
       for four new keys follow at once. The sorter and its two-entry queue
       take three processes, the fourth stays in its slot for 16 cycles, and
       the last new key is dropped (NO_PROCESS) where the specification
       frees the slot at the close. With short windows more processes can
       wait, so no queue depth covers every P.
     - major
     - The sorting network is pipelined at two levels a stage and takes a
       closed slot in every cycle. Slots that close together enter one a
       cycle, oldest first, and at most one slot opens a cycle, so a record
       finds a slot whenever one is idle or closing, for every P. A closed
       slot is pending for at most three cycles. Two levels take 1,125 ps
       at WC in synthesis.
     - ``compress/close_burst``, ``compress/sort_queue``, ``cmp_slots``,
       ``make synth-unit UNIT=compress``
   * - K13
     - f = 1, P = 200 ns, two points open a process and 30 more come 398 ns
       later with two INs of a made-up cycle among them, 32 records that
       fill the permanence queue. The queue releases them one a cycle from
       654 ns on, and a record reaches compression seven cycles after the
       queue finds it due. The ignored INs leave cycles without a record,
       the timer closes the process at 720 ns, and the last six points open
       a second process with the same key.
     - major
     - The close margin is 96 ns instead of 64 ns. It covers the release of
       a full permanence queue and the seven cycles to compression, 39
       cycles at a PERIOD of up to 2.4 ns. An assertion in ``fl_compress``
       reports a record that reaches it after a probe 352 ns past its tp.
     - ``compress/perm_burst``

Review of the schedule catch-up
-------------------------------

A reading of the egress RTL against the house rules found that a port caught
up with its schedule by a loop that searched a RAM. The search that replaces
it was reviewed from the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Every port has 512 schedule entries, 70 ns apart up to 36,030 ns of a
       40,000 ns cluster cycle, and 509 of them lie before the clock when
       it becomes synchronized again at 36,000 ns. Each port walks the
       skipped entries one by one at four or more cycles each, with eight
       ports sharing the bank. No BE frame starts on any port in the
       2,500 ns to the next instant, the walk is still behind at the
       boundary, and the TT frames waiting for the instant at 39,000 ns and
       for the next cluster cycle are aged (TT_AGED) instead of sent.
     - major
     - A binary search of at most ten reads, one registered step each for
       the address, the read, the capture and the compare, finds the first
       entry not passed, and the walk holds it within 132 cycles of the
       restart. Frames in the slots of skipped entries are settled by the
       slot flags, and a frame that an unsynchronized instant passed is
       dropped (TT_LATE) at its slot's next instant or by the slot sweep,
       which now also runs after the restart. The specification bounds the
       gap at 160 cycles.
     - ``top/catchup_full_bank`` (first start 108 cycles after the gain;
       fails on the walk)
