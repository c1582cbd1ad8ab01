Foula-TSN verification
======================

The top-level testbench drives the eight XGMII ports of ``fl_tsn`` through
PCS and link-partner models, programs the core over APB, and checks every
frame that leaves against a transaction-level reference model. The models
and the checks are written from the interface specification and the
register map, without reference to the RTL. Expected values come from the
model or from the link partner's own decoding of the wire, never from the
design.

Bench structure
---------------

The SystemVerilog side is small. ``tb_tsn`` holds the clock (2,353 ps), the
core, the APB requester and the test classes. Everything that runs per
cycle and per byte is C, called once a cycle over DPI at the falling edge:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - part
     - job
   * - receive PCS (per port)
     - makes one word every 6.4 ns from the partner's transmitter and hands
       words to the core at most one a cycle, in bursts of one to three
   * - transmit PCS (per port)
     - earns one take every 6.4 ns and raises ``i_tx_ready`` at most three
       cycles in a row
   * - partner transmitter
     - lays out mPackets (express, start, continuation, verify, respond)
       as lanes with the start in lane 0 or 4 and the deficit idle count,
       injects errors and fault ordered sets
   * - reference receiver
     - the receive rules of the specification run on exactly the words the
       core receives: classification, reassembly, drop reasons, receive and
       MAC merge counters, and the frames that reach forwarding
   * - output checker
     - the same receiver run on the words the PCS takes from the core, plus
       the transmit rules: start lane, gap of 9 to 15 bytes with the deficit
       idle count, fragment ends on 8-byte boundaries, the addFragSize
       minimum, final fragments of 60 bytes or more, no preemption while
       preemption is not active, a respond for every verify
   * - forwarding model
     - VLAN table, FDB with the bucket hash, destination masks, classes,
       lookup drops, stream table, generators and recovery instances,
       queueMaxSDU, R-TAG edits and padding
   * - scoreboard
     - finds each output frame by a tag in its payload and checks its bytes,
       its SMD against the port's preemption state and class, and its order
       within its output, class and ingress port

The CRC-32 of the model is computed bit by bit from the polynomial, so it
shares no table or code with the design. A frame that leaves the core is
accepted only if the output checker finds a good FCS, or a good mCRC on
every fragment and a good FCS on the last.

Reference model
---------------

The model runs at the frame level. The reference receiver passes each good
frame to the forwarding model when its last word enters the core, which is
also the commit order for frames of one port. For every frame the model
keeps its class, drop reason and the set of ports it must leave by, and,
per output, the bytes after the R-TAG edit and its place in the queue of
its class and ingress port.

- Frames from several ports are not ordered against each other at an
  output. The specification orders only the commits of one port.
- Where the specification leaves the outcome to timing (egress quotas under
  a flood, a frame in flight when a fault starts), the test names the
  classes or ports concerned and the model counts those copies as allowed
  to miss. The matching drop counter must then equal the number of copies
  that did miss.
- The reference receiver decides each drop by the first fault in byte
  order, as the specification orders them, so a receive drop has one
  expected reason. The one exception is a fragment of fewer than 60 frame
  bytes that also ends off an 8-byte boundary, which the counter check
  accepts as RUNT or FRAG_CNT.
- Frames left in reassembly at the end of a test keep their cells, so the
  free-cell check subtracts one cell per 128 bytes of each of them.

At the end of every test the bench waits until each partner has sent all
it queued and every expected copy has left, then requires that no copy is
missing, reads every per-port counter and compares it with the model, and
reads ``FREE_CELLS``, which must be 2,048.

Tests
-----

Every test runs on all eight ports with the PCS in burst mode, checks
every frame's fate and bytes, and ends with the counter and free-cell
checks. Seeds are fixed by the runner.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - what it checks
   * - ``selftest``
     - the partner transmitter looped onto the reference receiver: CRC check
       value, gaps and start lanes, starts inside and right after an
       mPacket, reassembly, and each receive error with its counter
   * - ``regs_reset``
     - reset values, an APB read and a write in the first cycle after
       reset, errors on unmapped, unaligned and read-only addresses
   * - ``regs_access``
     - read-write fields with their widths, byte strobes, a counter cleared
       by a write and all by CLEAR_COUNTERS, a window access to an unknown
       table refused
   * - ``express_unicast``
     - unicast between every pair of ports, 64 to 1,528 bytes, frames to
       the own port dropped as NO_DEST
   * - ``express_multicast``
     - group entries with several ports, broadcast flooded
   * - ``vlan_flood``
     - four VLANs with different members, flooding and dropping unknowns,
       non-member ingress, a disabled port, empty masks
   * - ``vlan_priority``
     - priority-tagged and untagged frames take the port's VID and PCP, the
       PCP map selects the class
   * - ``fdb_full_bucket``
     - five keys of one bucket: the fifth is reported full, an update of an
       existing key, a delete, the freed way reused; frames to every key
   * - ``fdb_delete_traffic``
     - deletes and inserts in one bucket while frames to its other keys
       flow
   * - ``rx_errors``
     - bad FCS, runt, oversize, /E/ inside a frame, bad SMD, a preemptable
       frame with a bad FCS, a frame ended by /E/ /T/, a bad verify, a
       runt shorter than its CRC
   * - ``rx_errors_reassembly``
     - errors while a frame is in reassembly: bad mCRC, bad final FCS,
       wrong fragment and frame counts, a new start, /E/ in a continuation,
       an unknown fragment count, express frames between fragments, an
       oversize reassembly, continuations with no start
   * - ``preamble_control``
     - /E/ or /I/ in place of each of the six preamble bytes 0x55 and a
       second /S/ in place of byte 4, before SMD-E and a good 64-byte
       frame, after a lane-0 and after a lane-4 start: one XGMII_ERR drop
       each, and no SMD drop or MM_SMD_ERR
   * - ``start_lanes``
     - /S/ inside an mPacket in either lane after either start lane, a
       lane-0 /S/ right after a lane-4 mPacket that ends in lanes 4 to 7,
       and starts right after ends that must be taken, the /T/ in every
       lane; receive and MAC merge counters and every frame's fate
   * - ``rx_preempted``, ``rx_preempted_short``
     - preempted input frames in two to four fragments with express frames
       between, fragments of at least 64 bytes, and of any size
   * - ``rx_fragment_offsets``
     - preempted input frames whose fragments end at frame offsets that are
       and are not multiples of 8, with and without express frames between
   * - ``rx_pmac_off``
     - preemptable SMDs with the receive pMAC disabled are SMD drops
   * - ``rx_short_fcs``
     - express frames and start mPackets of 4, 5, 7, 8, 12, 59, 60 and 63
       bytes with FCS, and short reassemblies, with the right and a wrong
       CRC: FCS or MCRC ahead of RUNT, and RUNT with the right one
   * - ``verify_rx_off``
     - verify and respond mPackets with a bad mCRC, 59 or 61 data bytes or
       /E/, with the receive pMAC disabled and enabled: MM_SMD_ERR each and
       no respond; a good verify with the pMAC disabled counts nothing
   * - ``link_fault_rx``
     - local fault mid-reassembly: LINK_FAULT drop, the core answers with
       remote fault, the link state, and the rest of the frame finds no
       start
   * - ``link_fault_tx``
     - remote fault: the core sends idle and keeps its queues, local fault:
       it sends remote fault; every frame leaves after the fault
   * - ``preempt_frag0`` to ``preempt_frag3``
     - the core preempts long preemptable frames for short express ones at
       addFragSize 0 to 3, at legal points only, one frame several times
   * - ``verify_ok``, ``verify_fail``
     - the verify procedure against a partner that responds or never does,
       the limit of verify mPackets, the interrupt causes and ``o_irq``,
       then preemption active or not
   * - ``verify_off``
     - verification disabled: no verify mPacket, preemption active, and
       inactive again once MM_ENABLE is cleared
   * - ``respond``
     - one respond for each verify from the partner, none with the receive
       pMAC disabled
   * - ``n1_disable``
     - preemption switched off with a preempted frame half sent: the frame
       ends as preemptable, nothing is lost, no cell is held
   * - ``n1_verify_restart``
     - verification restarted and failing with a preempted frame half sent
   * - ``n1_link_fault``
     - local fault with a preempted frame half sent: the frame is dropped
       and counted on the egress port, the partner's reassembly is reset,
       the free cells return to 2,048
   * - ``order_stop_disable``, ``order_stop_verify``, ``order_stop_link``
     - preemption stops while the preemptable reader holds a committed
       frame, by clearing MM_EN, by a verification restart, and by a link
       fault that ends with verification restarting, with later frames of
       the same, lower and higher classes queued: order within each class,
       strict priority while preemption is stopped, and an end bound
   * - ``order_start``, ``order_tc_preempt``
     - preemption starts while frames of classes that become preemptable
       are queued and being sent, and ``TC_PREEMPT`` is rewritten under
       traffic: order within each class
   * - ``order_random_1`` to ``order_random_4``
     - random ports, lengths, classes, preemptable classes, and stops and
       starts of preemption in each way at random moments, with the same
       checks
   * - ``quota_flood``
     - seven ports flood class 0 of one output past its quota; class 7 keeps
       its own quota and loses nothing, QUOTA counts every missing copy
   * - ``quota_ingress``
     - one port floods one class past its ingress quota into a congested
       output; another port's class into the same output and a third
       port's traffic lose nothing, NO_CELL counts every frame that missed
   * - ``rtag_edit``
     - R-TAG insertion, removal with padding, keep, a sequence generator
       across its wrap, a stream entry with a generator and a recovery
       instance refused
   * - ``frer_vector``, ``frer_match``
     - a stream replicated over two input ports into one recovery instance:
       both paths, one path failed, one delayed within the history,
       duplicates, a rogue number, out of order and tagless frames; every
       frame's fate and the eight instance counters against the model
   * - ``max_sdu``
     - queueMaxSDU drops on one port and class while the other copy of the
       frame leaves
   * - ``reset_mid_traffic``
     - reset with frames in flight on every port, then the core works again
       from its reset state
   * - ``throughput_64`` to ``throughput_1528``, ``throughput_mix``
     - line rate on every port into a permutation of outputs, one length
       per test or random lengths; no frame lost, the lag behind an output
       paced like the input grows by at most 16 cycles from the first to the
       last quarter of the frames, and the last frame ends within 128 cycles
       of that output's end
   * - ``throughput_preempt``
     - preemption active on every port with express and preemptable frames
       and 24 bytes of extra gap a frame, so that the load fits even if
       every express frame preempts
   * - ``throughput_rtag``
     - R-TAG removal at line rate
   * - ``gate_window``
     - class 7 alone in a 4 us window of a 20 us cycle: every frame starts
       at an open gate and its /T/ is taken before the gate closes
   * - ``gate_closed``
     - a class closed by its list keeps its frames until a new list opens
       it, then they all leave
   * - ``gate_hold``
     - class 7 behind a set-and-hold entry with preemption active: no
       preemptable mPacket on the wire in the held interval, MM_HOLD once
       a cycle, preemption at the hold
   * - ``random_mix_1`` to ``random_mix_3``
     - every kind of frame at once on all ports: unicast, groups, unknowns,
       two VLANs, preempted input frames, injected errors, PCS rates 100 ppm
       off nominal
   * - ``latency``
     - single frames at an idle output leave within 128 cycles of their
       last receive word
   * - ``express_wait``, ``express_wait_off``
     - express frames behind 1,528-byte preemptable frames: within 162 ns
       of their idle-output latency with preemption active, within a whole
       frame with it off, and more than the preemptive bound in that case

The runner gives the CPU seconds of each test. The suite must stay within
about 1,200 CPU-seconds and every test within 120.

Engineering notes
-----------------

- Eligibility is not visible at the ports, so we measure the express wait
  as the latency of an express frame behind preemptable traffic less the
  largest latency of the same frames at an idle output, measured first in
  the same test. The bound is then 162 ns (69 cycles) at addFragSize 0, and
  a whole frame plus 42 ns (546 cycles) with preemption off.
- The throughput tests offer exactly the line rate, so any deficit in the
  core's gap or in its datapath shows as a growing backlog. The latency of
  single frames varies with the length of the frame ahead, so the bench
  compares each frame's start with an ideal output that starts it when it
  has arrived and the previous frame has left at the input's pace. That lag
  is flat for a core without deficit. A test runs long enough that a
  deficit of one byte a frame adds about 40 cycles.
- With preemption active, express frames overtake, so only the end of the
  run is compared with the ideal output, whose pace includes the 24 bytes
  of extra gap a frame that the partner leaves.
- The /E/ error is placed on a byte whose value is 0xFE, so that the FCS is
  good whether the core's CRC takes the error lane's value or not, and only
  XGMII_ERR can apply.
- In the receiver model a control character other than /T/ and /E/ ends the
  mPacket at its own byte with XGMII_ERR. RUNT is decided only at a /T/, so
  it does not compete there.
- A test that reads a counter while traffic runs would depend on the
  counter pipeline, so counters are read only after the traffic drains.
- Gate checks take the network time of the rising edge at which the PCS
  takes the /S/ and the /T/ word, with ``i_time_ns`` driven as the cycle
  count times 2.353 ns.
- The FRER tests send one frame at a time, so that the commit order, and
  with it the copy that passes, is the sending order.
- The order tests take two copies of one class as ordered when they came
  from one ingress port, or when their receive ends lie more than 200
  cycles apart, so that the commit order is certain. While preemption is
  stopped, no copy may leave ahead of a copy of a higher class that was
  queued 300 cycles before the copy ahead of it started, except within 600
  cycles of the stop, since an offer made under the old state stands.

Mutants
-------

We check the unit benches with 30 one-line faults in the RTL, kept in
``dv/tsn/mutants/mutants.tsv``. They are deliberate test bugs, applied to a
copy of the RTL under the build folder and never to the product. The table
was drawn once all eight units had landed and was committed before any run.

- ``dv/tsn/mutants/draw.py`` lists every line of ``rtl/tsn/<unit>/*.sv``
  outside package files, declarations, reset conditions and labels, and
  shuffles the list with ``shuf`` on a fixed random source. Each unit gets
  three or four rows, and control and data lines are drawn half and half.
- A line's fault is the first that fits from a fixed list of operators:
  swapped comparison or logic operator, +1 for -1 and back, a removed
  negation, a negated condition, a flipped constant, a register read in
  place of its next value, and an index one lower.
- The test column names a test of the unit's own bench (``tsn_mac`` for
  rx and tx, ``tsn_fwd`` for ingress and forwarding).
- A row leaves the table only when its line is gone or it no longer
  builds, and a later draw (``make tsn-mutants-draw``) adds a row in its
  place. M19 left this way when the egress port was reworked, and M31
  replaced it.

``dv/tsn/mutants/run.py`` copies the RTL once for each unit bench, puts
every row of that bench behind a select on ``fl_mutant_pkg::active`` and
builds the copy once at -O0 (the MAC bench at -O1), so ``+mutant=<row>``
makes one row active and a mutant costs one run of its test. A fault in a
statement that spans several lines is selected over the whole statement.
Every named test must first pass with no mutant active. A mutant that
makes its test run past five times its CPU time has hung it and counts as
killed. ``make tsn-mutants`` runs every row and records the outcome, and
``make tsn-mutants-ci`` runs the rows of the units in
``TSN_MUTANT_CI_UNITS`` and fails on any survivor that is not shown
equivalent, waived or listed in the known issues as
``tsn_mutants/<row>``.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - rows
   * - killed by the named test
     - 20
   * - caught by a second test of the same bench
     - M15 (``tsn_egress/rtag``, which it hangs), M29 (``tsn_frer/table``),
       M31 (``tsn_bufmgr/reserve``)
   * - waived
     - M02 and M24, with their reasons in the table
   * - survived
     - M04 (no test writes an ordinary register while a table access is in
       flight) and M05 (no test bounds the wait of a port's release under
       contention). Both need a new unit test and are known issues until
       then.
   * - equivalent (eqy)
     - M21, M22 and M25, which change only the octets field of drop, SMD
       error and fragment events. The counters read octets only with the
       frame events. ``dv/tsn/mutants/rx_events.eqy`` cuts the octets field
       from the receive MAC's outputs, so eqy passes only if nothing else
       changes. Each check takes about 850 CPU-seconds over 872 partitions,
       and the same check fails on M20, which also changes the event kind.

eqy cannot prove M02, because it starts both designs from any state and
the change is a reset value. ``make tsn-mutants-equiv`` reruns the eqy
check of every row marked equivalent.

A CI run of all 30 rows takes about 490 CPU-seconds, of which the six
shared builds take 420 and the tests 75. This is above the 400
CPU-seconds aimed at for the mutants, and the builds are where it can be
cut.
