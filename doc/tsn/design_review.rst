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
