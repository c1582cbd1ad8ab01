Known issues
============

Every failing test, missed target, feature not yet built and weakness found
by a probe or by reading is listed here with its reason. The test runner reads
the first table: a test named there may fail without failing ``make test``,
and it is reported as a known failure. Every other test must pass.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - reason
   * - ``top/guard_correction``
     - Frames whose wire time spans the step after the correction point do
       not leave Π more before the next instant, so a TT frame behind one
       is late or lost (design review case R9). The egress guard band adds
       Π only within 64 ns of the correction point.
   * - ``top/walk_restart``
     - A TT frame held for an instant that passes while the node is not
       synchronized is sent at the slot's instant in a later cluster cycle
       instead of being dropped as TT_LATE.
   * - ``top/link_drop_burst``
     - TT aging drops on all eight ports at one boundary on top of ingress
       drops at line rate overflow a per-link drop counter queue, and the
       assertion stops the run.
   * - ``cluster/exp1``
     - In the one run that finished, an ``o_sync_time`` check missed by
       25 ns against the testbench's 24 ns tolerance, far from any step,
       while all 576 dispatch times and 192 steps matched the model. The
       cause (drift modelling or the clock output) is not found.
   * - ``cluster/exp2``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/exp4``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/exp3``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/exp5``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/exp6``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/staggered_power_up``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/relayed_cs_two_hops``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/babbling_sm``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/lying_cluster_time``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/lying_cm``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/remnant``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/cm_rejoin``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.
   * - ``cluster/cold_start``
     - The six-core cluster runs about 1,000 cluster cycles per second, and no
       run of 32 integration cycles finished before this landing, so the
       result against the 1 us precision target is not known yet.

Missed targets and features not yet built
-----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - state
   * - coverage target
     - ``make coverage`` (90 % of lines and branches, the test plan's cover
       points) is not built.
   * - mutants at the top level
     - 19 of the 30 drawn mutants belong to units tested at the top level and
       have not been run. Only the buffer manager and compression engine rows
       run in CI.
   * - formal proofs in CI
     - ``make formal`` (nine proofs, 21 tasks, all pass in about 8 minutes)
       is not part of ``make ci`` yet. The permanence queue is proved at 8 and
       16 entries, not at its real 32, where induction did not finish in five
       minutes. The buffer manager's link chain is left out of the ownership
       proof.
   * - place and route
     - ``make pnr`` is not built. No layout has been run.
   * - gate-level run
     - The synthesized netlist has not been simulated, from X in Icarus or
       otherwise.
   * - 425 MHz at the slow corner
     - ``make synth`` of the whole design gives a worst setup slack of
       -610 ps on a path in the register block's per-link drop counters
       (queue count to read index), before placement. The register block's arbiter drives the read address
       of 32 macros in one cycle and needs a registered grant. The protocol
       unit alone misses by 54 ps (``i_free_time`` to ``o_load``, a
       port-to-port path that passes in the whole design) and the register
       block alone by 12 ps. Every other unit meets timing. This is the first
       attempt. The whole-design run takes about 85 minutes.
   * - compression sorter arrays
     - The sorter's unpacked pipeline arrays are seen by the flow as a
       16,384-bit memory, so synthesis runs with ``--no-implicit-memories``,
       which also switches off the flow's check for large unmapped arrays.
       Packed arrays would let the option go.
   * - precision with rate correction
     - The cluster runs use RATE_LIMIT 0 or the value the cluster testbench
       sets; the rate trim is not measured on its own.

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
   * - egress release queue
     - Each port queues 16 releases. A burst of more than 16 TT overruns
       that the buffer manager does not take in time would lose a release.
       It is asserted, not handled.
   * - egress schedule walk restart
     - When the walk restarts (sync gained, or the bank differs from the one
       prefetched), instants passed during the skip stay idle without a
       drop, and PCF, RC and BE starts wait until the next instant is known.
   * - egress stream gaps
     - ``o_tx_tvalid`` can gap inside a frame when a MAC takes a beat every
       cycle for a whole frame while the banks are contended. The
       specification promises no gap only at the 10 Gb/s line rate.
   * - TT aging sweep
     - The aging sweep takes up to 512 cycles, so an integration cycle must
       be longer than that.
   * - link drop counter queues
     - Each drop source queues eight per-link updates. Above about 0.84 drop
       events per cycle in total the queues overflow (asserted). A burst of
       TT_AGED drops on many ports at one boundary comes closest.
   * - ingress latency margin
     - One lookup and one check are outstanding per port. The staging FIFO
       covers about 20 cycles of lookup or check latency at the MAC contract;
       the forwarding unit answers in 3 and 5.
   * - per-port drop counters
     - Kept in flops (576 bits per port, 4,608 in all) because a RAM cannot
       take several increments in one cycle.
   * - 32-bit counter saturation
     - Never reached in simulation.
   * - guard band at the correction point
     - The extra Π for a frame spanning the correction point is applied
       conservatively within 64 ns of it, and no top-level test steps the
       clock near an instant, so design review case R9 is covered only by
       the egress designer's harness, which is not committed.
   * - directed test for the cell-ownership counterexample
     - The buffer manager queues drops and releases for its chain walker,
       which its random tests exercise, but no directed test drops a frame
       and releases another's last copy in the same cycle.
   * - second-reading cases S2, S3 and S4
     - The rules are in the specification and the RTL, and the protocol unit
       tests cover sync loss and the CM cold start, but the cluster tests
       that show the cases (``cluster/remnant``,
       ``cluster/staggered_power_up``, ``cluster/cm_rejoin``) have not run
       to completion. No unit test makes a best point below INT_THRESHOLD
       count towards sync loss, or a CM in COLD_START integrate on INs.
   * - guard band span after the correction point
     - The step lands up to 320 ns after the correction point, but the
       egress guard band adds Π only within 64 ns of it. Schedules that keep
       instants out of the 320 ns after the correction point, as the
       configuration rules now require, are safe. The guard should cover the
       same span.
   * - protocol timing
     - The order matrix of the permanence queue makes 33 compares of 49 bits
       in one cycle. Synthesis of the unit misses 425 MHz by 54 ps.
   * - permanence queue with two markers
     - A bounded proof at 8 entries found that a record offered while two
       release markers are queued and the set is full is counted but not
       stored, so the queue's count leaks. It needs a stalled release or a
       marker keyed far ahead, which no test has shown. A marker should be
       accepted only while none is queued. Not fixed.
   * - policer wrap (S5)
     - The TAT is 64-bit whole ns and cannot wrap in service. No test idles
       a VL for seconds, because the free-running timer cannot reach seconds
       in simulation.
