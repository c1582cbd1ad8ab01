Known issues
============

Every failing test, missed target, feature not yet built and weakness found
by a probe or by reading is listed here with its reason. The test runner reads
the first table: a test named there may fail without failing ``make test``,
and it is reported as a known failure. Every other test must pass.

Failing tests and missed cover points
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``coverage/c_full_quota_updates``
     - The quota update queue cannot fill by design: it is popped in every
       cycle in which it holds an entry and takes at most one push a cycle,
       so it never holds more than one. The point stays to show it.
   * - ``coverage/c_full_egress_release``
     - A port's release queue cannot fill by design: its full flag needs all
       128 RAM words written behind the three-entry output stage and the
       four-entry read register (519 entries), while every entry names the
       head cell of a different frame and the buffer has 512 cells. The
       point stays to show it.
   * - ``coverage/c_full_link_drops_egress``
     - The egress link-drop queue cannot fill by design: an access uses
       the bank only when the queue is empty, so at most one update waits
       when the next arrives (asserted). The point stays to show it.
   * - ``coverage/c_full_ingress_stage``
     - The staging FIFO is sized for the MAC contract, so it fills only
       if a MAC breaks the inter-frame gap, which the MAC model never
       does.
   * - ``top/hi_forward_recovery``
     - The requirement asks a high-integrity node with an arbitrary
       correction fault to regain precision within the next cycle. After a
       forward fault above PI written after the correction point of cycle
       n, the node's IN of cycle n + 1 lies past its own correction point,
       so it is still off by the fault at the end of cycle n + 1 and integrates on that
       IN only at the correction point of cycle n + 2. The core and the
       synchronizer model agree on this, and the interface specification
       says that two correction points may be needed. The test keeps the
       requirement and fails on it.

Missed targets and features not yet built
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - high-integrity recovery from a forward fault
     - Missed. A high-integrity node regains precision within the next
       cycle after a backward correction fault and after a forward one
       written early in a cycle (``top/hi_forward_step``), but a forward
       fault larger than PI written after a correction point takes two
       correction points. In ``top/hi_forward_recovery`` (``make test``)
       the node stayed off by the fault until the correction point of
       cycle n + 2, 2,640.5 ns at worst with PI 300 ns on seed 1. The
       cluster experiments inject backward faults only.
   * - CI time
     - ``.ci/run`` passes pinned to 2 cores with every other job kept off
       them, in 3,067 s (51 minutes) for the release commit, and in 4,062 s
       (68 minutes) and 4,745 s (79 minutes) for later commits on machines
       with slower cores. All are inside CI's limit but past the aim of 30
       minutes, which only a machine with more cores meets.
   * - hold before placement
     - ``make synth`` of the whole design (the release's RTL) meets 425 MHz
       at WC (+381.3 ps), but its hold check at BC with the ideal clock is
       -1.7 ps on a path into an egress release-queue register file. Hold
       is repaired after clock tree synthesis, which no layout has reached
       for egress.
   * - coverage of the cluster tests
     - ``make coverage`` merges the unit and top-level suites. The cluster
       bench is built without coverage in CI. ``CLUSTER_COVERAGE=1``
       measures only the protocol, clock and compression units, but builds
       the six cores flat, which costs ``cluster/cold_start`` about three
       times the CPU of the hierarchical build (82 CPU-s hierarchical, 256
       flat with coverage). In an earlier landing that test added one line,
       three branches and no cover point to the unit and top-level figures.
       ``CLUSTER_COVERAGE=all`` covers the whole core.
   * - cluster bench build
     - The cores of the cluster bench are verilated as one hierarchical
       block. An assertion message from a core then names its scope with
       one extra level (the core's module name after ``u_core``), and the
       binary reports seven threads in its final lines, of which the extra
       ones stay idle (each test used less CPU than wall time).
   * - mutant waivers and equivalence
     - All 30 drawn mutants run in ``make mutants-ci``. One is waived: M05
       (the check arbiter held at one pointer is still fair enough for one
       outstanding check per port, and the order of checks across ports is
       free). M29 is killed by ``top/timer_carry``, which presets the
       free-running timer through the testbench backdoor. M24 is shown
       equivalent by a Yosys check that the changed flag has no reader but
       an assertion (``dv/formal/ing_word_first.ys``), not by eqy, because
       eqy over the whole ingress unit did not finish in 10 minutes.
   * - formal proof sizes
     - ``make formal-ci`` runs in CI. The permanence queue is proved at 8
       entries (k-induction, depth 3), not at its 32, because induction at
       32 did not finish in 3,000 s and the order set's pair matrix grows
       with the square of the depth. The order proof runs at 6 entries and
       8 data bits. The buffer manager's link chain is left out of the
       ownership proof, because its links are written by the quota unit
       and following a chain needs the quota, free list and release units
       with their 512-entry RAMs together.
   * - place and route
     - Missed for five of eight units. ``make pnr`` passes on the release's
       RTL for the forwarding unit (WC setup +10.4 ps, hold +50.2 ps, BC
       +452.5 ps and +16.3 ps, no DRC violation or unrouted net, 0.98
       hours, 9.1 GB) and the ingress unit at one port (+628.5, +66.5,
       +856.5 and +5.3 ps, 0.81 hours, 6.2 GB), and for the clock unit on
       the previous landing's RTL, whose synthesized logic is the release's
       (+36.6, +74.8, +899.8 and +42.0 ps). Forward's WC setup margin and
       ingress's BC hold margin are thin. The register unit (2 ports) was
       laid out only to placement in an earlier attempt, and compression,
       buffer manager, protocol and egress have not been laid out. Detailed
       routing time and memory follow die area, and the RAM macros with
       5 um halos fill about 80 % of the core of the macro units. A tighter
       floorplan (explicit macro positions, or smaller halos at higher
       utilization) is the next step.
   * - gate-level run
     - ``make gls`` runs on the netlist of the release's RTL. Only
       ``tt_basic`` runs on the netlist, and tests that use the testbench
       backdoor cannot. Every gate-level run is zero-delay, without SDF.
   * - rate correction in the cluster
     - ``cluster/rate_correction`` runs the experiments' cluster with
       RATE.SHIFT 5 and RATE_LIMIT 315,806 on seed 1 only. The other cluster
       tests keep RATE_LIMIT 0, as the reference's experiments have no rate
       correction.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - weakness
   * - buffer allocation rate
     - A returned frame takes the per-VL counter pipeline for one cycle, so
       allocation loses one cycle per returned frame. The architecture asks
       for one allocation per cycle. No top-level test has shown a drop from
       it.
   * - egress schedule search
     - After the clock becomes synchronized, or after a bank change, a port
       finds its next instant by a binary search of at most ten reads, and
       no PCF, RC or BE frame starts on it meanwhile: up to 160 cycles by
       the specification's bound with all eight ports searching one bank,
       108 cycles measured by ``top/catchup_full_bank`` with 512 entries on
       every port. The skipped entries are not read, so a frame in the slot
       of a skipped instant is judged only by its slot's flags, at the
       slot's next instant or by the slot sweep that follows the restart. An instant
       that a clock load or a bank change carries the clock past, without
       it passing while the clock is not synchronized, drops no frame: a
       frame waiting for it leaves at its slot's next instant or ages. The
       entry-by-entry walk of earlier releases dropped such a frame
       (TT_LATE) when it had entered in an earlier cluster cycle. The model
       has no clock loads, and no test makes one skip an instant with a
       frame waiting.
   * - egress stream gaps
     - ``o_tx_tvalid`` can gap inside a frame when a MAC takes a beat every
       cycle for a whole frame while the banks are contended. The
       specification promises no gap only at the 10 Gb/s line rate.
   * - per-link counter access
     - An APB access to a per-link drop counter waits until no egress update
       is queued and holds new release offers back meanwhile, so it waits at
       most 13 cycles longer than on an idle core (18 cycles measured by
       ``top/link_drop_read`` during an aging sweep). Each such access delays
       the buffer manager's release takes, and so cell return, by up to 13
       cycles.
   * - egress drop count delay
     - An egress drop is counted when the buffer manager takes the frame's
       release. After the worst aging burst up to 4,096 releases wait, so an
       egress count can show up to about 4,096 cycles after its drop.
   * - ingress latency margin
     - One lookup and one check are outstanding per port. The staging FIFO
       covers about 20 cycles of lookup or check latency at the MAC contract;
       the forwarding unit answers in 3 and 5.
   * - cell return after an egress drop
     - Cells and quota charges of a copy dropped at egress return when the
       buffer manager takes its release. The switch model holds them until
       its own bound on the release takes (2,066 cycles after the boundary
       for a full sweep of 2,047 copies, of which 16 cycles are the model's
       allowance for the offer and take pipeline, since the specification
       says only "about 2,048") and allows either fate for an arrival that a
       pending return could change. Only the four ``top/return_*`` tests
       settle such a fate, so in the other tests the model's strict
       prediction stands. The model still counts an egress drop, and sets
       DROP, when it predicts the drop, not at the release take, so counter
       reads in between are not compared.
   * - per-port drop counters
     - Kept in flops (4,608 bits, about 46,000 cells in ``make synth``)
       because several increments can meet in one cycle. A RAM would need
       two banks with update queues, as the per-link counters have, and wait
       states on reads that the register map promises to answer at once.
   * - correction markers under software steps
     - The state machine holds one correction marker while another waits in
       the permanence queue, and starts no new one until the queue has taken
       it. Software steps that cross three cycle ends while a marker waits
       (about 320 ns) leave the correction point of one skipped cycle
       unevaluated. ``protocol/marker_backlog`` shows two such steps with
       every correction point evaluated.
   * - CS grid in ``top/pcf_queue_full``
     - The test measures the CS period from its last two frames with a
       tolerance of 3 ns, which holds only because its CS_PERIOD of
       3,000 ns is a whole number of cycles. ``protocol/cs_period`` checks
       the grid over eleven periods of 5,003 ns.
   * - TT lateness in the reference model
     - The model predicts a TT frame as late from the previous TT frame's
       wire end at L + 24 bytes. The deficit idle count moves a single
       frame's wire time by up to 3 bytes either way, and the MAC's
       first-beat hold adds up to about 7.6 ns, so an instant that close to
       the start-window edge can be predicted wrongly. No test places one
       there.
   * - egress pacing step at the line rate
     - At the line rate the MAC's first-beat hold hides a pacing step that
       is one byte long or short. Only the last phase of
       ``top/line_rate_sustained``, in which the MAC never holds, checks the
       step exactly.
   * - first-beat hold length
     - ``top/line_rate_sustained`` reports the worst hold (7.06 ns, three
       cycles) but does not fail on it, because the specification gives the
       hold only as about 7.6 ns.
   * - egress look-ahead timer
     - The egress unit keeps its own copy of the low 12 bits of the clock's
       free-running accumulator to predict the timer two cycles ahead. It
       relies on the accumulator staying the plain sum of PERIOD from
       reset, which the assertion ``a_pace_ahead`` checks in RTL simulation
       only, and a testbench preset of the timer must move the egress pacing
       state too (the top-level backdoor does). The pacing span saturates at
       2^34 units of 2^-16 ns, so a BYTE_TIME above about 170 ns is not
       supported.
   * - policer wrap (S5)
     - The TAT is 64-bit whole ns and cannot wrap in service.
       ``top/timer_carry`` presets the free-running timer through the
       testbench backdoor to just below 2^31 ns and then to just below its
       carry into bit 32. On the RTL a frame arriving 2^31 + 2,500 ns after
       its policer's TAT conforms, a TAT that has crossed 2^32 ns while the
       arrival has not still drops the early frame, and frames after the
       carry get the model's fates. No test idles a VL for longer than
       2^32 ns, takes a TAT near 2^64 ns or polices over seconds of real
       operation with a drifting timer, and the preset runs in RTL
       simulation only.
   * - quota isolation check
     - The assertion that a refused allocation meets one of its own limits
       recomputes the class, port and pool limits independently, but its
       per-VL part compares the design's own VL count against the VL's
       quota, so a fault that reads the wrong VL's count would pass it.
   * - clock load resolution
     - The clock load is registered, so its cycle time is computed from the
       free-running timer of the cycle before plus one PERIOD and may be one
       2^-16 ns unit low. The protocol unit bench allows that one unit.
