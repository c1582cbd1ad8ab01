Foula-TSN design review
=======================

The architecture was reviewed before design work by a reviewer who had no
part in it and read only the requirements and the plan. The reviewer worked
concrete cases through the plan, at limits and mode changes and against the
budgets, and reported only faults that could be shown. Each row gives the
failing case, its severity, the fix that went into the plan and the
specification, and the test or run that covers it. A covering test that
fails or does not exist yet is listed in the known issues.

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
   * - N1
     - A 1,500-byte class 0 frame is preempted after 400 bytes, then
       software clears the port's preemption enable, or the link drops and
       verification fails on its return. The remainder could only go as a
       continuation, which is now illegal, so the frame is lost inside the
       port or its reader holds 12 cells for ever. The opposite change would
       preempt a frame begun with SMD-E, which the partner drops for its
       FCS.
     - critical
     - A frame's format is fixed at its SMD, and an SMD-E frame is never
       preempted. A change of preemption state takes effect at the next
       preemptable frame boundary. A link fault drops the frame in
       progress, counted, with its cells returned, and resets the counts
       and the reassembly on both sides.
     - ``tsn_top/n1_disable``, ``tsn_top/n1_verify_restart``,
       ``tsn_top/n1_link_fault``, ``tsn_mac/disable_mid_frame``,
       ``tsn_mac/verify_restart_fail``, ``make tsn-model`` (``mac_merge``)
   * - N2
     - With preemption active, class 1 (preemptable) starts a 1,500-byte
       frame 100 ns before a set-gate-states entry closes it and opens
       class 3. Only the first fragment had to fit and no hold covers the
       close, so class 1 bytes run 1.1 us into class 3's window.
     - major
     - The whole-frame guard band applies to preemptable frames too; the
       first-fragment rule applies only at a close that a hold covers. The
       invariant names the one overrun left, by the express time that
       preempted the frame after it started.
     - ``tsn_egress/gate_preempt`` at unit level; the top-level test of
       the schedule is not built (listed)
   * - N3
     - Port 1 sends 1,518-byte preemptable frames and port 4 64-byte
       express frames to port 2 at exactly 10 Gb/s together. Nearly every
       express frame preempts, each preemption adds 24 bytes, and port 2 is
       1.4 % oversubscribed and drops.
     - major
     - Preemption overhead counts as oversubscription, like R-TAG
       insertion. The throughput target with preemption active is stated at
       a load whose overhead, counted as if every express frame preempted,
       fits the line rate.
     - ``tsn_top/throughput_preempt`` (the load of the fix); the overhead
       case shown as oversubscribed in the model is not built (listed)
   * - N4
     - Recovery instance R idles 2 ms. Copy A of sequence 500 reads R and
       passes; the sweep reads R's old state a cycle later, sees the reset
       timer expired and writes TakeAny over A's update, so copy B of 500
       passes too. The latent error sweep loses counts the same way.
     - major
     - The sweep enters the recovery pipeline as a pseudo-commit in an idle
       slot, and its updates take part in the same forwarding.
     - ``tsn_frer_rcvy/sweep_race`` (every relative cycle), recovery pipeline
       model in ``make tsn-model``
   * - N5
     - A 1.2 us cycle of four 300 ns entries keeps class 0 open throughout.
       A 1,518-byte class 0 frame needs 1.22 us, a three-entry look-ahead
       sees 900 ns, so the frame never fits and class 0 fills its quota.
     - major
     - At list installation a backward pass twice round the list stores
       with each entry, per class, how long the class stays open after the
       entry ends, capped at one maximum frame time. The guard band reads
       one entry and is exact.
     - ``tsn_egress/gate_n5`` at unit level; the top-level test is not
       built (listed)
   * - N6
     - With history 8 and the last pass at 100, a rogue frame numbered 200
       is discarded by the standard's algorithm although no copy of 200
       passed, which the recovery invariant forbade.
     - minor
     - The invariant allows discarding a number outside the window.
     - ``tsn_frer_rcvy/rogue``

Receive start review
--------------------

The plan for start characters in the receive aligner was reviewed in the
same way, with the specification and the plan only. In that plan the
aligner follows whether its output is inside an mPacket and realigns only
outside one. The reviewer checked its cases on a small model of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - ``/S/ 55 55 55 55 55 55 00`` (bad SMD), then ``/S/``, six 0x55,
       SMD-E and a good frame in the next word. The decoder goes idle at
       the header fault and takes the second /S/ as a start, although it
       lies inside the first mPacket. The same follows /E/, OVERSIZE,
       NO_START and an ignored verify, for a second /S/ in the lane of the
       first one.
     - major
     - The aligner passes an /S/ that lies inside an mPacket on as /E/.
       The decoder counts both as the same fault inside an mPacket and
       ignores /E/ while idle.
     - ``tsn_mac/rx_start_lanes``, ``tsn_mac/rx_start_enum``
   * - S2
     - A lane-4 mPacket ends in lane 4, then ``/S/ 55 55 55 /S/ 55 55 55``.
       The text did not say whether the ignored lane-0 start opens an
       mPacket, so the count of the frame after the lane-4 /S/ could not
       be predicted.
     - minor
     - The specification states that a start that is not taken opens no
       mPacket and the next /S/ in either lane is taken.
     - ``tsn_mac/rx_start_enum``
   * - S3
     - A verify mPacket cut by an /S/. Row 5 of the drop table reads
       XGMII_ERR, the verify rules MM_SMD_ERR.
     - minor
     - The specification states that a verify or respond mPacket with a
       fault counts MM_SMD_ERR only.
     - ``tsn_mac/rx_start_lanes``

Reader change review
--------------------

The plan for frame order across a change of the preemption state was
reviewed in the same way, with the requirements, the architecture, the
specification and the plan only. In that plan a committed frame stays with
its reader until the MAC has taken its last word, the other reader does not
take its class meanwhile, and while preemption is not active the express
reader takes only classes above those the preemptable reader holds. The
reviewer worked the cases by hand. Two rows (RC9 and RC10) were found while
the amended plan was built and modelled.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RC1
     - The preemptable reader has class 5 pending when ``TC_PREEMPT`` makes
       class 5 express. The reviewer expected the idle express reader to
       load and commit the same queue head.
     - none
     - Not a fault. A class pending at one reader is already kept from the
       other. An assertion now checks that no class is pending or held at
       both readers.
     - assertion ``a_class_one_reader``
   * - RC2
     - A class 3 frame is committed under the first-fragment check at a
       close that a hold covers, then ``MM_EN`` is cleared. The frame goes
       out whole as an express frame and ends about 660 ns into the held
       window, later still behind a class 7 burst.
     - major
     - None in this change. Listed in the known issues.
     - not tested
   * - RC3
     - With preemption off, a class 2 frame waits until the last word of a
       held 1,528-byte class 3 frame is taken, then its start delay runs
       with the wire idle, so it starts about 1,600 ns after it became
       eligible against 1,282.8 ns.
     - major
     - A held frame frees its class when the MAC starts it as an express
       frame, since nothing can overtake it then.
     - ``tsn_egress/mm_free``
   * - RC4
     - ``TC_PREEMPT`` goes from 0x0F to 0x00 with preemption active while
       the preemptable reader holds a class 3 frame, and class 0 floods.
       The held frame and every later class 3 frame wait without bound.
     - major
     - The express reader takes only classes above a held preemptable
       reader frame whose class is no longer preemptable, with preemption
       active too.
     - ``tsn_egress/tc_flood``, ``tsn_top/order_tc_preempt``
   * - RC5
     - After preemption becomes active, a class 7 frame waits for a whole
       frame that the express reader took before the change, about
       1,240 ns against the 162 ns of the addFragSize table.
     - major
     - The specification states this one-time whole-frame wait.
     - the order only, in ``tsn_egress/mm_rise`` and
       ``tsn_top/order_start``; no test measures the wait
   * - RC6
     - The preemptable reader holds a short class 3 frame and a class 6
       frame behind it when preemption stops, so a class 5 frame waits for
       both.
     - minor
     - Not a fault. A reader commits a frame only once the frame ahead is
       formed to its last word, and the output FIFO holds four words
       against seven or more in a frame, so the older frame has started.
       Started as preemptable, it keeps preemption active until it ends.
     - assertion ``a_held_overflow``
   * - RC7
     - Frames committed before a link fault stay offered and are sent
       after it, with no gate check.
     - minor
     - None in this change. Listed in the known issues.
     - not tested
   * - RC8
     - The plan named no test and no model change.
     - minor
     - Unit, top-level and model checks added.
     - ``tsn_egress/mm_fall``, ``tsn_top/order_stop_*``,
       ``tsn_top/order_random_*``, ``make tsn-model``
   * - RC9
     - A held frame starts in the cycle in which preemption becomes
       active. It goes out as preemptable while the transmit MAC showed
       egress preemption as not active for its whole length, so an express
       frame of its class could preempt it and end first.
     - minor
     - The MAC's preemption state follows a preemptable frame from its
       first word.
     - assertion ``a_active_format`` (no directed test)
   * - RC10
     - The preemptable reader has a frame pending when preemption stops.
       Before it gives way, the express reader loads and commits a lower
       class, which then leaves first. Found by the MAC merge model with
       pending frames.
     - minor
     - A pending frame whose reader loses its class gives way, and until
       it has, the other reader takes no class at or below it.
     - ``tsn_egress/mm_pending``, assertion ``a_commit_below_yield``
