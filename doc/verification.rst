Verification
============

The design is checked by three kinds of testbench, all in SystemVerilog and
all run by ``make test`` through ``dv/run_tests.py``:

* unit testbenches for the buffer manager, the compression engine and the
  protocol engine (``dv/unit``), each with its own model;
* the top-level testbench (``dv/tb``), one switch with MAC and APB
  bus-functional models and the C reference model over DPI;
* the cluster testbench (``dv/cluster``), six switches over a link model,
  with the per-node synchronizer model.

Expected values come from the models, never from the design. Every test
runs with assertions on and from a random initial state.

Egress pacing and line rate
---------------------------

The scoreboard checks every egress start against the pacing rule of the
interface specification (section Streams, Egress). The switch model keeps
each port's pacing point on its free-running timer in units of 2^-16 ns,
from the start cycles and lengths that the MAC models see, and a start
before the pacing point fails. The timer origin is known only to a cycle,
so a start one unit early is accepted.

The MAC models run a 10GBASE-R wire with the deficit idle count. A frame
takes 8 bytes of preamble, its L bytes and 4 bytes of FCS, every start falls
on a 4-byte lane, and the gap is 12 bytes less the idles deleted for the
alignment. The count of deleted idles stays between 0 and 3, so the
long-run gap is exactly 12 bytes. The receive side sends at this rate when a
test asks for the line rate. The transmit side drains the egress stream at
it and holds ``i_tx_tready`` low at a frame's first beat until its wire can
begin the frame within 3 bytes. The wire position at a core edge is taken
from the simulation time of the last line clock edge.

``top/line_rate_sustained`` sends every port at the line rate into an
output of its own, one size after another and then a random mix of 64 to
1,518 bytes on the test's seed. The outputs are a rotation of the inputs
that changes with the size, loopback included. At each size the outputs are
held until six frames wait on every one of them and are then drained at the
line rate. We take a frame whose last beat came at least 64 cycles (the
commit window of section Egress scheduling) before the previous start as
ready at its pacing point. After the first start of a size every frame
meets this, and each of them is checked on its own:

* a start that the MAC did not hold must come in the first cycle at or past
  its pacing point (at most one cycle, 2.35 ns, past it);
* a start that the MAC held past its pacing point must come in the first
  cycle in which ``i_tx_tready`` is high;
* once the MAC has held one start of the size (the first beat offered in an
  earlier cycle than its handshake, with the wire setting ``i_tx_tready``),
  the transmit wire must not idle past the deficit idle count, so the idle
  wire bytes after that hold must sum to zero. Idle bytes before it are
  reported and not failed, because the specification makes no promise
  there;
* the MAC must hold at least one start of every port at every size. The
  pacing step is 3 bytes short of the wire's average, so a port that never
  runs ahead of its wire is too slow, and the idle check would otherwise
  check nothing.

The hold before the first start of a size is the test's own stall and does
not count as a hold. The worst hold is reported and not failed, because the
specification gives it only as about 7.6 ns.

A last phase sends 24 frames of 64 bytes per port into MACs that keep
``i_tx_tready`` high, so no start is held and every start must come in the
first cycle at or past its pacing point. The pacing point then never
re-bases, so a port whose step is one byte longer than L + 21 falls behind
by one byte per frame and is more than one cycle late by the fourth start.
The phases at the line rate would not show this reliably. A step one byte
long loses against the wire only after a gap that the deficit idle count
shortened to 9 bytes (67-byte frames and the mix), and then only when the
previous start reached the wire within 0.8 ns, so those phases see it only
by chance. A step one byte short is also seen only in the last phase, as a
start before its pacing point, because at the line rate the MAC holds such
a port's starts past the pacing point.

BYTE_TIME keeps its reset value (52,418, 200 ppm short of the wire) and
PERIOD keeps its reset value, so the core's timer runs 25 ppm slow against
the testbench clock (2,353 ps). Pacing therefore offers frames 3 bytes and
about 175 ppm faster than the wire, and the MAC's hold sets the rate. Each
size runs 24 frames per port, 23 of them checked, and the mix 48. The
checks are per frame and do not need a backlog to accumulate, so the length
is set by the deficit idle count pattern (it repeats within four frames) and
by the payload rate figure.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - phase
     - frames per port
   * - 64, 65, 66, 67, 128, 256, 512, 1,024 and 1,518 bytes with FCS
     - 24 of each size in turn, 60 to 1,514 bytes on the stream
   * - mix
     - 48, uniform from 64 to 1,518 bytes with FCS
   * - 64 bytes, MAC never holding
     - 24

The test also fails when fewer than 23 starts per port and size could be
checked, a copy is missing, out of order or altered, any drop is predicted,
or a source strays from the line rate by more than the deficit idle count
allows. It prints a RESULT line per phase with the egress payload rate of
the eight ports over their starts on the core's timer, the idle wire bytes
after and before the first hold, the number of held starts, the worst hold
and the latest unheld start past its pacing point.

An egress that paces at L + 27 bytes and re-bases on every start is slower
than the wire, so the MAC holds none of its starts and every checked start
is at least 6 bytes (4.8 ns) past the pacing point. The test fails at every
size on it.

The guard check of every PCF, RC and BE frame counts the frame's
(L + 27) x BYTE_TIME from its start, not from the rise of ``o_tx_tvalid``,
so a first-beat hold of the MAC is inside the span that must end before the
port's next TT instant.

``top/throughput_fixed`` bounds the drain time of each size by the wire,
because the MAC's hold sets the rate: (L + 24) bytes of 0.8 ns per frame, 3
bytes of deficit idle count, one cycle of start rounding, the first frame's
arrival, the last frame's transfer at the line rate and 2,000 ns for the
first frame's readiness and start latency.

Coverage
--------

Coverage is taken from the same binaries and runs as the tests, so that CI
does not build or run anything twice. The unit and top-level binaries are
built with ``--coverage-line --coverage-user`` (toggle coverage is not used),
and the cover-point files in ``dv/coverage`` are compiled into them. The
cluster binary is built without coverage unless ``CLUSTER_COVERAGE=1``
(protocol, clock and compression units) or ``all`` is given,
because coverage nearly doubles its CPU time and the cluster suite is most of
the CI time.
``dv/coverage/coverage.vlt`` turns coverage off for the testbench and model
files, which are not measured. ``make COVERAGE=0`` builds without coverage,
in a build folder of its own, for timing runs.
``dv/run_tests.py`` gives each test its own file,
``<build>/coverage/tests/<suite>/<test>.dat``, and removes the old one before
the test starts.

``make coverage`` runs the tests and then ``dv/coverage/report.py``, which
merges the files with ``verilator_coverage --write``, writes an annotated
copy of the sources with ``--annotate`` and checks the result.
``make coverage-report`` only merges and checks, and ``COVER_DAT`` can point
it at the files of another run.

We count Verilator's coverage points in ``rtl/`` only. A point is one source
location, and it is hit when any instance reached it in any test. The figures
are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - figure
     - points counted
   * - lines
     - every ``line`` point (statement blocks and case arms)
   * - branches
     - every ``branch`` point (both arms of each ``if`` and ``?:``) and every
       case arm

The target is 90 % of lines and 90 % of branches, over the whole RTL after
exclusions. Per-file figures are printed but not checked.

The target fails when:

* a test in a test list has no coverage file (a listed known failure is
  reported but allowed);
* a line of the merged file cannot be parsed;
* a point has no source line, or an exclusion matches no point;
* a figure is under 90 %;
* a cover point is missed, or is declared but not found in the merged file.

Cover points
------------

The cover points are ``cover property`` statements in modules that are bound
into the RTL by ``bind``. Each is named ``c_<point>`` and reported by that
name, hit when any instance hit it. Where a point needs an internal signal,
the bind connects it by hierarchical name, so a renamed register breaks the
build rather than the point.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - group
     - bound into
     - points
   * - drop reasons
     - ``fl_regs``
     - ``c_drop_<reason>`` for each of the 18 reasons, seen on any drop
       source at the counters
   * - protocol states
     - ``fl_protocol``
     - ``c_<role>_<state>`` for every state that the role can take (SM 6,
       SC 4, CM 5)
   * - protocol transitions
     - ``fl_protocol``
     - ``c_<role>_<from>_to_<to>`` for every transition of the state
       machine in the specification (SM 15, SC 6, CM 8), and
       ``c_<role>_to_disabled``
   * - integrity modes
     - ``fl_protocol``
     - ``c_<role>_standard_synced`` and ``c_<role>_high_synced``, the role in
       SYNC or STABLE in each mode
   * - compression
     - ``fl_compress``
     - ``c_cmp_k1`` to ``c_cmp_k32``, a process closing with k points, and
       ``c_cmp_f0`` to ``c_cmp_f2``
   * - queues and buffers
     - each owner
     - ``c_full_<queue>`` for the ingress staging RAM, VL, word, write,
       frame and store FIFOs, the cell buffer, the quota update FIFO, the
       drop and release job FIFOs, the egress PCF queues and release queues,
       the permanence queue and its per-port limit, the compressed-PCF
       queue, the four compression processes and both drop counter queues
   * - schedule swap
     - ``fl_egr_port``
     - ``c_swap``, ``c_swap_tt_in_slot`` (a TT frame waits in a slot when the
       active bank changes) and ``c_swap_tt_on_wire`` (a TT frame is being
       sent)
   * - corner cases
     - ``fl_compress``, ``fl_ingress``, ``fl_regs``
     - ``c_cmp_window_edge``, ``c_cmp_adjacent_cycles``,
       ``c_cmp_adjacent_wrap``, ``c_cycle_wrap``, ``c_tc_beyond_dmax``, and
       the swap points above

A record is on an observation-window edge when its distance from tp1 of a
live process with the same type, cycle and cluster time is exactly a whole
number of windows (up to f + 1). Processes are adjacent when two live
processes hold cycles c and c + 1, and ``c_cmp_adjacent_wrap`` needs c + 1
to have wrapped to 0.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file,
a piece of the source line that it matches and the reason. Matching by
source text keeps the rule in place when lines move. A rule that matches no
point fails the target, so a stale rule is removed with the code it
covered.

We exclude only code that is not design logic or that Verilator cannot
count:

* the assertion section of each module (its ``ifndef SYNTHESIS`` block),
  whose failure arms run only when a check fails;
* functions that are only called with constant arguments, which Verilator
  folds at elaboration, so their points read zero however often the logic
  is used.

A rule on a line that opens a function, a task or an ``ifndef`` covers the
whole block. Default arms that the state encoding cannot reach would also
qualify, but none is excluded yet.

Anything else that is not hit needs a test, or is listed in the known
issues.

Known misses
------------

``report.py`` reads the first table of the known issues by the same rule as
``dv/run_tests.py``. A row named ``coverage/<point>`` lets that point be
missed, and ``coverage/line`` or ``coverage/branch`` lets a figure be under
target. The miss is still printed. A test listed there as a known failure may
have no coverage file.

Results
-------

The figures below come from ``make coverage`` in a full ``.ci/run`` of this
landing (unit and top-level suites):

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - run
     - lines
     - branches
     - cover points
   * - unit and top-level suites
     - 97.7 %
     - 97.9 %
     - 128 of 132

331 points are excluded by 27 rules. The unhit points are mostly arms of
the TT service and aging sweep, the packing paths of the egress release
queue, saturation arms of counters, and two default arms that the encoding
may not reach (``fl_prot_fsm`` and ``fl_ing_write``). The case arms of
``class_slot`` in ``fl_buf_quota`` read zero although all three classes pass
through it, which looks like the same Verilator behaviour as for constant
functions. It is not excluded.

The missed cover points:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - points
     - why
   * - ``c_full_quota_updates``
     - cannot fill: popped in every cycle in which it holds an entry
   * - ``c_full_egress_release``
     - cannot fill: it would need 519 entries, one per frame head cell, of
       512 cells
   * - ``c_full_link_drops_egress``
     - cannot fill: an access uses its bank only when the queue is empty
   * - ``c_full_ingress_stage``
     - fills only if a MAC breaks the inter-frame gap, which the MAC
       contract excludes (a write stall injected from the testbench backdoor
       does fill it)

Queues that ports alone cannot fill are filled by top-level tests that
inject a stall from the testbench backdoor (``top/ingress_stall``,
``top/link_drop_stall``), with every frame's fate, the counters and
``o_rx_tready`` still checked against the model.

Timer carries
-------------

The free-running timer carries out of its low word of whole ns after 2^32 ns
(4.3 s), and the synchronized clock reaches the same word boundary only
after as long, which no simulation reaches from reset. ``top/timer_carry``
therefore starts both a few microseconds before their carries.

The free-running timer is preset through the testbench backdoor while the
core is idle. ``fl_tb_backdoor.sv`` adds a whole number of ns to every stage
of the timer at a falling edge. Each stage is set from the timer's output
value plus the preset, advanced by one PERIOD for every cycle by which it
leads the output, and both registered carries are recomputed, so the
pipeline stays coherent. The switch model moves its own timer by the same
amount (``fsm_free_offset``), so arrival stamps, policer times and TC
residences follow the preset and the synchronized clock does not move. The
synchronized clock is never preset. A client integrates on a compressed IN
whose cluster time we choose, and a software step takes it back across a
carry.

.. list-table::
   :header-rows: 1
   :widths: 25 30 45

   * - carry
     - how it is reached
     - what crosses it
   * - timer bit 31 (2^31 ns, where mutant M29 strikes)
     - timer preset to 2^31 - 12,000 ns, engine off
     - RC frames on two policers (three over contract), PCFs with TCs of
       0xFED4_0000 and 0xFFFF_FFFF whose TC carries into bit 32 at egress,
       and two PCFs with TCs above 2^32 LSBs that must be dropped as PCF_TC
       (DMAX 70,000 ns for this step)
   * - timer carry into bit 32
     - timer preset to 2^32 - 45,000 ns, 2^31 ns after the first preset
     - a policer idle for 2^31 + 2,500 ns, then policers whose TAT crosses
       the carry (four over contract), PCFs switched with their TC checked,
       BE at 90 % load on a paced port, and a compressed IN that arrives
       before the carry and becomes permanent after it
   * - synchronized time into bit 32 inside a cycle
     - CYCLE_LEN 20,070 ns, integration on cycle 213,996, so 2^32 ns falls
       at cycle time 7,366 of cycle 213,999
     - TT frames in every cycle from 213,997 to 214,000 and corrections of
       -300, +250, -499, +499 and +50 ns. The -499 ns step lands after the
       crossing and takes the clock back below 2^32 ns.
   * - cluster time into its high word at a cycle start
     - CYCLE_LEN 16,384 ns, integration on cycle 262,142 with LOSS_CYCLES
       255, timer preset so that it carries 3 us before the cycle start
     - a TT instant at exactly 2^32 ns, RC and BE under the guard band,
       PCFs across the timer's carry
   * - cluster time borrow at a cycle start
     - SW_STEP of about -7,000 ns at 2^32 ns + 6 us
     - TIME_LO captured below 2^32 ns and TIME_HI read above it, CYCLE, a
       TT frame for the next cycle start

Every frame's fate, the TT start window, the TC of every switched PCF, the
drop counters and FREE_CELLS are checked against the model. ``o_sync_time``
is compared with the model in every cycle and must cross 2^32 ns four times
upwards and twice back. Each correction is checked as a jump of
``o_sync_time`` and in LAST_CORR.

With mutant M29 (the timer's carry taken from bit 31) the test fails at the
first RC frame after 2^31 ns, and the TC of the PCFs that follow is off by
multiples of 2^32 ns.

The test does not reach the timer's high word carry at 2^64 ns, which lies
outside service, and it cannot run on the gate-level netlist, because the
registers it presets are gone after synthesis.

Schedule catch-up
-----------------

``top/catchup_full_bank`` fills bank 1 of every port with 512 entries,
entry e at 400 + 70 e ns of the 40,000 ns cluster cycle up to 36,030 ns and
two entries of slot 255 at 39,000 and 39,500 ns, with entries 2s and
2s + 1 on slot s. The standalone engine is switched off at 21,000 ns and on
again at 36,000 ns, so 509 entries lie before the clock at the gain. BE
frames arrive at 30,000 ns for every port and wait, because no BE frame
fits between two instants 70 ns apart. From the rise of ``o_sync_valid``
the test takes each port's first start and fails when one comes more than
176 cycles later: the specification's 160 cycles from the clock being
synchronized, plus 16 for the instant at 36,030 ns, which has passed by the
time the walk holds it. The test also fails when a port has no BE frame
waiting at the gain.

Four TT frames, each to all eight ports, sit in the slots of skipped
entries, and their fates come from the switch model: slot 175, whose
instants pass while the clock is not synchronized (TT_LATE by the slot
sweep after the gain); slot 183, which entered in the cluster cycle before
and whose instant passes unsynchronized (TT_LATE likewise); slot 68,
which entered after its instants (sent in the next cluster cycle); and
slot 255, which entered in the cluster cycle before and whose instant lies
after the gain (sent at 39,000 ns). On the entry-by-entry walk the test
fails: no port starts a frame in the 1,061 cycles from the gain to 2,000 ns
before the next instant, and the frames of slots 68 and 255 are aged. The
test takes about 11 CPU-s, most of it in the 8,192 table writes.

Synchronization engine at the top level
---------------------------------------

The tests in ``dv/tb/fl_tb_tests_sync.sv`` run the synchronizer model
(``fl_sync_model``) beside the core. ``dv/tb/fl_tb_sync.c`` queues the
model's events for the testbench, and every register the engine reads is
copied into the model when a test starts. A PCF is placed on its permanence
point to 2^-16 ns: its TC is written once the core has taken its first
beat, from the arrival stamp of that cycle. The model receives the same
frame with the same arrival. Engine PCFs are taken at a sink on the
PCF_PORTS port, and the dispatch point of each is its start stamp less its
TC plus STATIC_DELAY.

Our stamps count the timer from the release of reset, and the core's timer
starts four cycles later. A difference of two stamps is therefore exact up
to one unit of 2^-16 ns, which ``cm_fine_offsets`` allows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and check
   * - ``cm_slot_close``
     - CM, f = 2, eight rounds. Four processes of 17 to 20 points, opened
       within 1 ns by SM bits 0 to 3, get a point in every window and close
       together. INs of four new keys then become permanent 1 ns apart from
       0 to 100 ns after the last close. Every compressed IN the model sends
       must leave at its dispatch point (within 2^-7 ns, the fine check is
       the next test), and NO_PROCESS and PQ_FULL must match the model. The
       plan keeps at most 28 records in the permanence queue.
   * - ``cm_fine_offsets``
     - CM, f = 1, 32 rounds with P and Tco drawn anew. Three INs become
       permanent at tp1, tp1 + a and tp1 + b, with a off the 2^-8 ns grid,
       so the compressed IN is due at tp1 + 2P + Tco + a to 2^-16 ns.
   * - ``short_reset``
     - Resets of 2, 3 and 4 edges, twice each, after traffic and a software
       step, with an ID read in the first cycle after reset. The 24 samples
       of ``o_sync_time`` after reset must read floor((c - 7) x PERIOD),
       and initialization, registers and the frames that follow are
       checked as usual.
   * - ``hi_forward_step``
     - High-integrity SC, cluster lengths 1, 1 and 4, two rounds each. The
       testbench plays the CM, whose IN of three bits is permanent at TS of
       every cycle. A software step of PI + 20 to 3,000 ns is written 200
       to 1,000 ns into cycle n. The node must stay synchronized (STATUS
       against the model in every cycle) and be back on its phase before
       the step, within 2 ns, at the end of cycle n + 1.
   * - ``hi_forward_recovery``
     - As above with a fault of 1,100 to 3,000 ns written 400 to 700 ns
       after the correction point of cycle n. It measures the worst offset
       after the correction point of cycle n + 1 and the cycle of recovery,
       and fails when the offset is above PI.

In the client tests ``o_sync_time`` at an edge is compared with the model's
clock of three cycles earlier, within the 4 ns of the interface
specification, except within a step's landing window. After every
integration the core's clock runs one period (2.35 ns) ahead of the
model's, which is within the period that the specification leaves open, so
the tests measure the node's return against its own offset before the
fault.

Bank swaps at the last beat
---------------------------

``top/tt_window_swap`` and ``top/policer_swap`` check that a frame takes its
TT window or its policer's INCR and LIMIT from the bank that is active when
its last beat is taken. Each swap is requested 2,000 to 3,000 ns into
cycle 0 of a cluster cycle (CYCLE_LEN 6,000 ns, CLUSTER_LEN 2), and every
port offers one frame whose last beat is taken k cycles before or after the
swap, k from -20 to 20 (-16 to 8 for the policers). The test places the
beats itself in the MAC model's crossing FIFO, no slower than the line and
within 32 beats of catch-up, so the last-beat handshake falls on the
planned cycle.

The switch model swaps when cycles x PERIOD reaches the boundary, a few
cycles before STATUS shows the new bank (the core's timer alone starts four
cycles after reset). A TIME_LO read returns ``o_sync_time`` of the rising
edge that begins its access phase, one cycle before the read ends, which
the test measures, and we take STATUS to be sampled at the same edge. We
read STATUS at every
other edge across three swaps without traffic, one parity after the other,
and move the model's synchronized clock back (``fsm_engine_step``) so that
it swaps at the first edge at which STATUS shows the new bank. The bank at
a last beat is then the bank that STATUS shows at the edge of the handshake.
Every later swap is read again and must change at that edge.

The expected fate is computed in the test from the bank at the last beat
(the window, or the cell-rate algorithm on the arrivals), compared with the
model's, and checked against the frames each egress port sends and the
per-port drop counters. The tests print the k of every case that went
wrong. ``top/egress_burst_ready`` holds ``i_tx_tready`` low on every port
while 56 frames, each to all eight ports, collect in the buffer, then raises
it on all eight in the same cycle and keeps it high.

Simulation cost
---------------

Coverage roughly doubles the simulation time. CPU time was measured with
``dv/run_tests.py`` on a machine with a load of about 18 on 8 cores, so the
figures are rough:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - test
     - without (cpu-s)
     - with (cpu-s)
     - increase
   * - ``top/flood``
     - 3.9
     - 8.6
     - 120 %
   * - ``protocol/sm_coldstart``, ``sync_loss``, ``hi_reintegrate``
     - 1.35
     - 2.15
     - 60 %
   * - ``cluster/cold_start``
     - 181.0
     - 331.5
     - 83 %
   * - ``cluster/exp5``
     - not run
     - 1,630
     -

The cluster binary of this table still counted the testbench lines. Turning
that off changed ``top/flood`` little (from 9.5 to 8.6 cpu-s), so the cost
is in the RTL line counters and the cover points. On the cluster suite, which
is nearly all of the CI time, this is far above the 20 % that CI can afford.
The two cluster tests add 0.6 % of lines and no cover point to what the unit
and top-level suites reach.

Gate level
----------

We simulate the whole-design netlist from ``make synth`` with functional
models and no timing, so every gate-level run is zero-delay and uses no SDF.
``dv/gls/fl_gls_netlist.py`` first rewrites the netlist. It reads each cell's
function from the PDK's slow-corner RVT liberty files, turns every
combinational cell into one continuous assignment and places the flops of a
module in one always block. The module hierarchy is kept, with one file per
module. The RAM macros use the models in ``dv/gls``, which follow the
contract of the wrappers in ``rtl/common``. A cell whose function is not a
plain expression or a rising-edge flop fails the rewrite.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - target
     - simulator
     - check
   * - ``gls-rams``
     - Verilator
     - The macro models against a reference of the wrappers' contract.
   * - ``gls-x``
     - Icarus
     - Starts from X and holds ``i_rst_n`` low for 20 cycles with the MAC
       streams and APB idle. ``o_rx_tready``, ``o_tx_tvalid``, ``o_pready``,
       ``o_pslverr``, ``o_sync_valid`` and ``o_irq`` must then be 0 or 1 for
       6,000 cycles, which covers the 4,096-cycle table sweep.
   * - ``gls-test``
     - Verilator
     - ``tt_basic`` with the top-level testbench, checked against the
       switch model as in RTL simulation.

The testbench sources are used unchanged, but ``fl_tb_backdoor.sv`` is left
out of ``gls-test`` because the registers it writes do not exist in the
netlist. A test that presets counters through it fails on the netlist.
``make gls`` runs the three targets in turn, and a missing netlist or tool
fails it. Every step runs under a virtual memory limit of 9.5 GB
(``GLS_MEM_KB``), so a step that outgrows a shared machine fails instead of
being killed.

