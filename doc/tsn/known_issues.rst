Foula-TSN known issues
======================

Every failing test, missed target, feature not yet built and weakness found
by a probe or by reading is listed here with its reason. The test runner
reads the first table: a test named there may fail without failing
``make tsn-test``, and it is reported as a known failure. Every other test
must pass.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``tsn_top/quota_flood``
     - A bench fault. The bench's drain ends while copies that the model
       treats as possibly dropped are still queued for port 0, so its
       drop and FREE_CELLS checks run too early: the model counts every
       copy not yet seen as dropped, and the cells of the 20 queued
       copies are still held. With 30,000 more cycles before the checks,
       every copy is released, FREE_CELLS returns to 2,048 and the test
       passes (a probe, not committed).
   * - ``tsn_top/quota_ingress``
     - The same bench fault as quota_flood, with 3 copies still queued.
   * - ``tsn_top/frer_vector``
     - Recovery instance 4 counts 22 DISCARDED where the model expects
       24. The recovery unit counts duplicates only in DISCARDED and
       rogue frames in ROGUE, as the specification now says; the model
       has not been checked against that rule yet, so the fault may be in
       either.
   * - ``tsn_top/frer_match``
     - Recovery instance 4 counts 12 DISCARDED where the model expects
       13, as frer_vector.
   * - ``tsn_mutants/M04``
     - The register unit's mutant M04 survives ``tsn_regs/table_window``:
       no test writes an ordinary register while a table access is busy.
       A test for that case is not written yet.
   * - ``tsn_mutants/M15``
     - The egress mutant M15 was caught by ``tsn_egress/rtag``, which it
       made hang, until the readers were reworked to select their next
       frame ahead. It now survives both tests, and no test that kills it
       is written yet.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - status
   * - 425 MHz on ASAP7
     - Not measured. No synthesis of Foula-TSN has been run, so no unit is
       known to meet the clock. The gate engine's 64-bit compares and adds
       and the register unit's counter adders are the likeliest long paths.
   * - express wait with a respond due
     - The transmitter sends a due respond ahead of a waiting express
       frame, so while the partner verifies the port an express frame can
       wait up to 84 byte times (67.2 ns) more than the bound, about
       188.8 ns against 162 ns at addFragSize 0. No test sends a verify
       while express frames wait.
   * - gate target, FRER network target
     - The gate target (seven ports flooding into one output with class 7
       behind a hold), the review's N2 and N5 schedules at the top level,
       list changes with extension and truncation, time steps and
       ``i_time_valid`` low, the review's N3 overhead case shown as
       oversubscribed in the model, and the FRER network test over two
       link models are not built as top-level tests. The egress unit bench
       covers N2, N5 and list changes with extension and truncation.
   * - first synthesis
     - ``make synth`` has no Foula-TSN target yet.

Features not finished
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - feature
     - status
   * - mutants
     - All 30 rows run in ``tsn-mutants-ci``. M04 and M15 survive (listed
       above), M21, M22 and M25 are shown equivalent with eqy outside CI,
       and M02 and M24 are waived with their reasons in the table.
   * - FRER tests
     - Latent error detection and the reset timeout are tested only in the
       recovery unit bench, not at the top level. The N4 race is covered by
       the recovery unit bench and the recovery pipeline model.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - weakness
   * - lost final fragment
     - A preemptable frame whose final fragment is lost holds its cells in
       reassembly until the next start fragment or a link fault, because the
       receiver has no reassembly timer.
   * - gate list changes
     - The change time is computed once the admin list has been read, up to
       800 cycles after the request, so an admin base time less than about
       2 us ahead is met late. Every gate shows closed for up to four cycles
       while a new list loads.
   * - guard band start delay
     - The guard band adds 276 ns (64-byte frame) to 445 ns (1,528 bytes)
       to the mPacket time, and as much to the minimum first fragment at a
       close that a hold covers. Most of it is the reader's worst start
       delay at the buffer's worst read waits, which a frame seldom meets,
       so windows must be sized well above their frames' wire time. A class
       whose windows are sized by the mPacket alone never sends.
   * - express guard band and addFragSize
     - The guard band of an express class adds 150 bytes for the rest of a
       preemptable fragment that cannot be cut, which is the worst case at
       addFragSize 0 only. At addFragSize 1 to 3 that rest can reach 214,
       278 or 342 bytes (Worst-case express wait), so an express frame can
       end up to 51.2, 102.4 or 153.6 ns after its gate closes. No test
       sends an express frame at a close with addFragSize above 0.
   * - preemptable start after express
     - Express frames that delay a preemptable frame's start are not
       included in its guard band.
   * - frame held across a stop of preemption
     - A preemptable frame committed under the first-fragment check at a
       close that a hold covers goes out whole as an express frame when
       preemption stops before it starts, so it can end after its gate
       closes, inside the held window, and later still behind higher
       classes (design review RC2). No test covers it.
   * - committed frames across a link fault
     - Frames a reader took from their queues before a link fault stay
       offered and are sent after it without a new gate check (design
       review RC7). No test covers it.
   * - express class behind a held frame
     - After ``TC_PREEMPT`` makes a class express while the preemptable
       reader holds a frame of it, lower express classes wait for that
       frame, which does not start or resume while the hold is in force.
       A lower express class can then miss a window that the hold
       protects. Found by reading; not tested.
   * - reader change without a directed test
     - Two parts of the reader change are checked by assertions only: the
       transmit MAC's preemption state taking the format of a preemptable
       frame started in the cycle in which preemption becomes active, and
       the few cycles in which a pending frame gives way and the other
       reader takes no class at or below it. No test reaches either
       moment (a probe that put back the old transmit logic passed every
       ``tsn_mac`` test).
   * - short fragment off an 8-byte boundary
     - A start or continuation mPacket with a good mCRC that ends off an
       8-byte boundary with fewer than 60 frame bytes in all is dropped as
       FRAG_CNT with ``MM_ASSY_ERR``. The reference model accepts RUNT or
       FRAG_CNT there and counts no ``MM_ASSY_ERR``, so no test sends the
       case. The specification does not settle which reason comes first.
   * - hold look-ahead
     - The hold looks one entry ahead, so ``HOLD_ADVANCE`` must be shorter
       than the entry before each set-and-hold entry.
   * - table window
     - A table access has no time-out: an owner that never acknowledges
       leaves BUSY set until reset.
   * - transmit ready
     - ``o_ex_ready`` and ``o_pre_ready`` of the transmit MAC follow
       ``i_tx_ready`` combinationally.
   * - file sizes
     - ``fl_tsn_tx.sv`` and the gate engine are close to or past the split
       guideline of about 600 lines of logic.
