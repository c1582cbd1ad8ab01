# Foula

Two switch cores for a flight-computer SoC, each usable alone, in
SystemVerilog for one 425 MHz clock on ASAP7. They share only the RAM
wrappers, FIFO and arbiter in `rtl/common`.

- Foula-TTE, a time-triggered Ethernet switch with a fault-tolerant clock
  synchronization engine (`rtl/fl_tte.f`, top `fl_tte`).
- Foula-TSN, a time-sensitive bridge with its own MACs, frame preemption,
  time-aware gates and frame replication and elimination
  (`rtl/tsn/fl_tsn.f`, top `fl_tsn`).

`make ci` builds and tests both, and is what CI runs through `.ci/run`.
Foula-TSN's own targets carry the prefix `tsn-` (`make tsn-ci`, `make
tsn-test`, `make tsn-model`, `make tsn-mutants`).

## Foula-TTE

Foula-TTE is an eight-port 10 Gb/s time-triggered Ethernet switch core in
SystemVerilog with a fault-tolerant clock synchronization engine. By register
setting the engine acts as synchronization master (SM), synchronization client
(SC) or compression master (CM) in clusters of up to 32 masters. The core runs
on one 425 MHz clock and targets ASAP7.

```
            +-----------+   lookup/check   +-------------+
 rx[0..7] ->| fl_ingress|----------------->| fl_forward  |  VL table, policers,
   AXI4-S   |  x8       |<-----------------|             |  TT receive windows
            +-----------+                  +-------------+
              |  cells, commit     ^ PCF records
              v                    |
            +-----------+  enqueue +-------------+   descriptors  +-----------+
            | fl_bufmgr |--------->| fl_egress   |<---------------|fl_protocol|
            | 4 banks   |<---------| x8 ports    |                | permanence|
            +-----------+  reads   +-------------+                | states    |
                                     |  tx[0..7] AXI4-S           +-----------+
                                     v                         records |  ^ compressed
            +-----------+  time    +-------------+                     v  | PCFs
 APB4 ----->| fl_regs   |--------->| fl_clock    |<-- steps ------ +-------------+
 irq <------|           |  config  | 64.16 time  |                 | fl_compress |
            +-----------+          +-------------+                 +-------------+
```

### Features

- Eight 64-bit AXI4-Stream ingress and egress ports behind 10GBASE-R MACs.
- TT, RC and BE classes on 4,096 virtual links, each bound to its ingress port
  and, for protocol control frames, to the SM bit it may carry.
- TT frames at their instants from a double-banked 512-entry schedule per
  port, with receive windows banked alongside and swapped at the cluster-cycle
  boundary.
- 1,024 GCRA policers with 64-bit theoretical arrival times.
- 128 KiB shared buffer in 256-byte cells over four banks, per-port, per-class
  and per-link quotas and a reserved TT pool.
- Strict-priority RC, deficit round robin BE, length-aware guard band, and
  frame starts paced to the wire so that every port keeps the 10 Gb/s line
  rate with any frame size.
- Transparent clock with per-port static delay.
- Clock synchronization after *Analysis of fault-tolerant methods for clock
  synchronization in time-triggered Ethernet* (Computer Engineering and
  Design, 2015): permanence, compression with the fault-tolerant average,
  acceptance windows, cold start and clique detection, standard and high
  integrity.

The specification is [doc/interface.rst](doc/interface.rst). The contracts
between units are in [doc/microarchitecture.rst](doc/microarchitecture.rst).
Software uses [sw/fl_tte_regs.h](sw/fl_tte_regs.h).

### Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3 and a C++ compiler. The test command, which CI runs through
`.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the whole design), `elab`
(Yosys elaboration, no latch, loop or multiply driven net), `test` (unit,
top-level and cluster testbenches with assertions on, listed in
`dv/*/tests.txt` and `dv/unit/*/tests.txt`), `coverage` (line, branch and
cover-point coverage of the unit and top-level tests, merged and checked),
`mutants-ci` (all 30 drawn mutants) and `formal-ci` (every SymbiYosys proof
with a CPU limit each). Failing tests and missed cover points that are listed
in [doc/known_issues.rst](doc/known_issues.rst) do not fail the run. The
stages run in one `make -j$(nproc)` and share its job slots: the proofs run
beside the cluster tests once the simulation builds are done, and the mutants
after the tests. Every stage prints a `time <stage>:` line with its wall and
CPU seconds, and `dv/run_tests.py` prints the CPU seconds of every test.

The cluster bench verilates the core as one hierarchical block
(`dv/cluster/hier.vlt`), so its six cores share one compiled model. It is
built flat when `CLUSTER_COVERAGE` is set. The unit and top-level benches are
built at -O1 and the cluster bench at -O2 (`CLUSTER_OPT_FAST`).

Other targets: `make model` (protocol models, needs Debian's `rumur`), `make
synth`, `make synth-unit UNIT=<name>`, `make pnr UNIT=<name>`, `make gls`,
`make formal`, `make mutants`, `make coverage-report COVER_DAT=<dir>`. How
coverage is taken is in [doc/verification.rst](doc/verification.rst).

### Release 1.0 status

The register map reports version 1.0. Every feature of the specification is
built, and the known issues list no data loss, hang or missing feature. One
target is missed: a high-integrity node that takes a forward correction
fault larger than Π after a correction point regains precision only at the
second correction point (`top/hi_forward_recovery`, see the known issues).
The release's RTL is that of commit 44e71b8. The checks were run from fresh
clones with an empty HOME, as a new user would, and not all of them pass:

| check | how it was run | result |
|---|---|---|
| `.ci/run` | commit 44e71b8, pinned to 2 cores (`nproc` 2) with every other job kept off them | passes in 3,067 s (51 min), 6,004 CPU-s, 140 Foula-TTE and 151 Foula-TSN tests |
| `make synth` | commit 93198bf (the release's RTL) | 984,207 cells, 266 RAM macros, +381.3 ps at WC |
| `make gls` | the netlist of that `make synth` | passes: RAM models, reset from X and `tt_basic` on the netlist |
| `make pnr` | each unit on its own from one config and SDC: forwarding and ingress on the release's RTL, clock on the previous landing's, whose synthesized logic is the release's | forwarding, clock and ingress pass; the other five units have not passed (see Layout) |
| `make model` | commit 44e71b8 | both Murphi models finish with no error |

Layout is the open item (see Layout below and the known issues).

### Measured results

Figures below come from the 2-core `.ci/run` of commit 44e71b8 unless a row
says otherwise. The later commits change only documentation. Each names the
make target that produced it. Targets that have not been met or measured
are in [doc/known_issues.rst](doc/known_issues.rst).

#### Tests (`make test`)

| suite | tests | result |
|---|---|---|
| unit: buffer manager | 10 | all pass |
| unit: compression engine | 16 | all pass |
| unit: protocol state machine | 25 | all pass |
| top level | 72 | 71 pass, `hi_forward_recovery` fails (listed) |
| cluster (six cores) | 17 | all pass |

Throughput comes from `top/line_rate_sustained`. Every port receives frames
at exactly the line rate (a 10GBASE-R wire with the deficit idle count) into
an output of its own, 24 frames per port of each size with FCS (64, 65, 66,
67, 128, 256, 512, 1,024 and 1,518 bytes), then 48 frames per port of a
random mix. The transmit MAC model holds a first beat until its wire can
begin the frame, as the specification's MAC contract says. Each start is
checked against the pacing point of the specification, and once the MAC has
held one start of a size, the test fails on any idle wire byte before the
port runs out of frames. A last phase with MACs that never hold checks the
pacing step itself, which catches a step one byte long or short.

| frame size with FCS | egress payload (`top/line_rate_sustained`) | line rate | idle wire bytes after the first hold | worst hold |
|---|---|---|---|---|
| 64 | 57.22 Gb/s | 57.14 Gb/s | 0 | 4.71 ns |
| 65 | 57.47 Gb/s | 57.41 Gb/s | 0 | 7.06 ns |
| 66 | 57.81 Gb/s | 57.67 Gb/s | 0 | 4.71 ns |
| 67 | 57.96 Gb/s | 57.93 Gb/s | 0 | 4.71 ns |
| 128 | 67.05 Gb/s | 67.03 Gb/s | 0 | 4.71 ns |
| 256 | 73.05 Gb/s | 73.04 Gb/s | 0 | 4.71 ns |
| 512 | 76.41 Gb/s | 76.39 Gb/s | 0 | 4.71 ns |
| 1,024 | 78.16 Gb/s | 78.16 Gb/s | 0 | 4.71 ns |
| 1,518 | 78.76 Gb/s | 78.75 Gb/s | 0 | 7.06 ns |
| mix, 64 to 1,518 | 77.57 Gb/s | | 0 | 7.06 ns |

The payload figures lie a little above the line rate because the
testbench's 2,353 ps clock runs the core's timer 25 ppm slow against the
line clock. No frame was dropped and every copy was delivered. The unheld
starts came at most 2.33 ns (one cycle is 2.35 ns) past their pacing point.

Other figures from the top-level tests (each test prints a `RESULT` line):

| figure | test | measured | target |
|---|---|---|---|
| worst TT start offset under flood | `top/flood` | 0 cycles | 16 cycles |
| worst TT start offset, flood with corrections of up to ±Π near instants | `top/guard_correction` | 1 cycle | 16 cycles |
| worst TT start offset, swap to a new bank with an instant at offset 0 under flood | `top/swap_flood` | 1 cycle | 16 cycles |
| worst TT start offset across timer and synchronized-time carries | `top/timer_carry` | 2 cycles | 16 cycles |
| TT frames lost, conforming RC frames dropped under flood | `top/flood`, `top/guard_correction` | 0, 0 | 0, 0 |
| eight ports at line rate, 1,514-byte frames, drained within the bound from the wire | `top/throughput_fixed` | 67.48 Gb/s egress payload, no loss | no loss |
| eight ports at line rate, 60 to 1,514 bytes | `top/throughput_mix` | 68.93 Gb/s egress payload, no loss | no loss |
| eight ports of back-to-back 60-byte frames | `top/line_rate_min` | 57.22 Gb/s egress payload, no loss | no loss |
| CS dispatch points of an SM in COLD_START against the CS_PERIOD grid (5,003 ns) | `protocol/cs_period` | 0 to 2.29 ns late, 11 periods | under one cycle |
| first PCF, RC or BE start after synchronization is gained with 509 of 512 entries passed on every port | `top/catchup_full_bank` | 108 cycles from `o_sync_valid` | 160 cycles |
| compressed INs lost when four processes close together and four new keys follow at once (8 rounds) | `top/cm_slot_close` | 0 of 64 | 0 |
| dispatch point of a compressed IN against tp1 + 2P + Tco + s[1], three points off the 2^-8 ns grid (32 rounds) | `top/cm_fine_offsets` | within 1 unit of 2^-16 ns | exact, to the bench's 1 unit |
| high-integrity client, forward step of up to 2,335 ns early in a cycle | `top/hi_forward_step` | 0.5 ns off its offset before the step at the end of the next cycle | within Π by the next cycle |
| high-integrity client, forward fault of 1,100 to 3,000 ns after a correction point | `top/hi_forward_recovery` | 2,640.5 ns off through the next cycle, back at the second correction point | within Π by the next cycle (missed) |

#### Cluster (`make test`, suite `cluster`)

Six full cores (four SMs, two CMs, f = 1) over the C link model, with the
reference's drift rates from -2.5e-4 to 2.5e-4, per-link delays of 0.5 to
25 us in the static-delay registers, a 100 us integration cycle and 32
integration cycles after every fault-free node has reached SYNC. Every
dispatch time and correction step matched the synchronizer model to 0.1 ns,
and `o_sync_time` matched it within the specification's 4 ns (worst 3.3 ns).
The correction faults of the experiments are backward steps (-1,050 ns).
Forward faults are run at the top level (`top/hi_forward_step`,
`top/hi_forward_recovery`).

| test | worst pairwise offset among fault-free nodes | target | faulty node |
|---|---|---|---|
| `cluster/exp1` (no fault) | 53 ns | 1 us | |
| `cluster/exp2` (silent SM, restarts) | 55 ns | 1 us | |
| `cluster/exp3` (inconsistent omission) | 53 ns | 1 us | |
| `cluster/exp4` (backward correction fault of 21 x 50 ns, standard) | 53 ns | 1 us | SM3 back within precision two cycles after each fault (cycles 14, 16, 18) |
| `cluster/exp5` (exp3 and exp4 faults, high integrity) | 53 ns | 1 us | SM3 back within precision in the next cycle (13, 15, 17) |
| `cluster/exp5_standard` (the same faults, standard) | 53 ns | none claimed | SM3 detects a clique and is back two cycles after each fault |
| `cluster/exp6` (exp2, exp3 and exp5 faults together) | 55 ns | 1 us | SM3 back in the next cycle (13, 15, 17) |
| `cluster/rate_correction` (no fault, rate correction on with RATE.SHIFT 5) | 53 ns (10 ns over the last 16 cycles) | 1 us | every node's rate within 2e-8 of the cluster's after 24 cycles |

The review cases (`babbling_sm`, `relayed_cs_two_hops`, `lying_cluster_time`,
`lying_cm`, `staggered_power_up`, `clock_offset_seconds`, `cm_rejoin`,
`remnant`, `cold_start`) pass with the same worst offset (49 to 53 ns).

The six cores share one compiled model. In the `.ci/run` of commit 44e71b8
each of `exp1` to `exp6`, `exp5_standard` and `rate_correction` took 172 to
222 CPU-s, the review cases 47 to 134, and the suite 2,468 CPU-s.

#### CI time (`.ci/run`)

| run | machine | tests | wall | CPU-seconds | result |
|---|---|---|---|---|---|
| commit 44e71b8 (both blocks), fresh clone, empty HOME, CI=true, in a cpuset of 2 cores that no other job used | 2 cores | 291 and 60 mutants | 3,067 s (51 min) | 6,004 | passes |
| commit 7543436 (both blocks, Foula-TTE's RTL that of 44e71b8), the same way on another machine with slower cores | 2 cores | 294 and 60 mutants | 4,062 s (68 min) | 7,964 | passes |
| commit 92210d1 (both blocks, Foula-TTE's RTL that of 44e71b8), the same way on a machine with slower cores still | 2 cores | 313 and 60 mutants | 4,745 s (79 min) | 9,393 | passes |

The other six cores of the machine ran synthesis, the gate-level steps and
the Murphi models meanwhile. In this run the simulation builds took about
20 minutes, the test stage 2,008 s and 2,973 CPU-s (the proofs run inside
it), the mutants 358 s and 646 CPU-s, and Foula-TSN's stages 1,068 CPU-s.
In the run of commit 7543436 the other six cores stayed idle. The test
stage took 2,638 s and 4,137 CPU-s, the mutants 544 s and 745 CPU-s, and
Foula-TSN's stages 1,314 CPU-s. The cluster suite, whose RTL and tests are
those of commit 44e71b8, took 3,591 CPU-s against 2,468 there, so that
machine's cores were about 1.45 times slower. In the run of commit 92210d1
the other six cores ran little but the Murphi models. The test stage took
3,479 s and 5,563 CPU-s, the mutants 391 s and 747 CPU-s, and Foula-TSN's
stages 1,458 CPU-s. The unchanged cluster suite took 4,874 CPU-s, about
twice the release run's. The aim of 30 minutes is met only on a machine
with more cores.

#### Synthesis (`make synth`, ASAP7, slow corner WC, 425 MHz)

Post-synthesis static timing before placement at WC with an ideal clock and
no wire parasitics, with the RAM arrays mapped to the PDK's fakeram and
fakeregfile macros. Paths from `i_rst_n` are not timed before placement,
because the top-level reset net is unbuffered there (set `FL_TIME_RESET=1`
to time them). Both synthesis targets end with `syn/report_synth.py`, which
splits a run by unit and submodule, counts flops by name in the netlist and
classes each register by its declaration.

The run below is of commit 93198bf, whose RTL is the release's. It took 45
minutes with four cores, 5.7 GB peak.

| unit | cells | flops | RAM macros | area (um2) | flop area (um2) |
|---|---|---|---|---|---|
| fl_egress | 393,026 | 52,945 | 92 | 90,109 | 19,298 |
| fl_ingress (eight ports) | 189,762 | 37,159 | 32 | 34,401 | 13,544 |
| fl_compress | 119,240 | 21,954 | 0 | 17,741 | 8,002 |
| fl_protocol | 95,189 | 19,717 | 0 | 14,738 | 7,187 |
| fl_regs | 81,634 | 8,962 | 32 | 18,890 | 3,267 |
| fl_bufmgr | 62,572 | 4,156 | 76 | 67,612 | 1,515 |
| fl_forward | 10,819 | 1,088 | 34 | 21,434 | 397 |
| fl_clock | 9,522 | 1,200 | 0 | 1,324 | 437 |
| fl_tte top level (with flattened ingress FIFOs) | 22,443 | 4,932 | 0 | 3,334 | 1,798 |
| whole design | 984,207 | | 266 | 269,585 | |

The whole design meets 425 MHz at WC before placement with +381.3 ps
(minimum period 1,971.7 ps). The worst path runs from a per-link count RAM
of the buffer manager's quota unit to its last-count register. The worst
hold check at BC with the ideal clock is -1.7 ps, into the read address of
an egress release-queue register file (the register file's 50 ps hold time
against an ideal clock), which clock tree synthesis and hold repair in
layout address.

The compression engine's sorting network is pipelined at two levels a
stage, so a closed process enters it in the cycle of its close. The sorter
holds 13,275 flop bits and 82,473 cells, and a stage takes 1,125 ps at WC
(OpenSTA on the `make synth-unit UNIT=compress` netlist at eight points).
The largest flop groups:

| unit | register | bits | contents |
|---|---|---|---|
| fl_egress | `u_reader` `stage_word_r` | 8 x 1,536 | three prefetched words for the TT and the queue stage |
| fl_ingress | `u_frame_fifo`, `u_word_fifo` | 8 x (1,352 + 1,296) | frame summaries and words, four entries each |
| fl_compress | `u_sorter` `data_r` | 10,240 | nine sorter stages of 32 offsets of 40 bits (with `tag_r` and `o_data`) |
| fl_egress | `u_reader` `fifo_r` | 8 x 1,024 | active frame word FIFO, four entries |
| fl_egress | `u_pcf_queue` | 8 x 688 | PCF descriptor queue, four entries |
| fl_compress | `pts_r` | 5,120 | 32 points of 40 bits in each of four compression processes |
| fl_regs | `u_port_drops` `count_r` | 4,608 | 144 drop counters of 32 bits |
| fl_protocol | `u_permq.u_order` `data_r` | 4,125 | permanence queue payload, 33 entries |

None of these can go into a RAM wrapper as it stands. The FIFOs are four
entries deep and show-ahead, and at that size the wrapper keeps them in flops
(its macro threshold is 4,096 bits). The other groups are read or written
several times per cycle.

#### Coverage (`make coverage`)

Line and branch coverage of the RTL and the test plan's 132 cover points,
over the unit and top-level suites, from the `.ci/run` of commit 44e71b8.
The cluster bench is built without coverage in CI, because coverage costs it
far more CPU than its tests add (see the known issues).

| run | lines | branches | cover points |
|---|---|---|---|
| unit and top-level suites | 98.2 % | 98.1 % | 128 of 132 |

Of the four missed points, three are queues shown unable to fill by design
and one needs a MAC that breaks the inter-frame gap. Each is listed with its
reason in the known issues.

#### Layout (`make pnr`)

`make pnr UNIT=<name>` takes one unit alone through the OpenROAD flow for
ASAP7 at 425 MHz with the one config (`syn/config.mk`) and SDC
(`syn/constraint.sdc`), timed at WC and BC. `syn/check_pnr.py` fails on a
negative setup or hold slack at either corner, an unrouted net, a router DRC
violation, a missing report, or a slack of a whole period or more (nothing
timed). Units past about 40,000 cells are laid out at a reduced size set in
`syn/config.mk` (ingress one port, regs and bufmgr two ports, compress eight
points, protocol four permanence entries, egress one port).

Port delays are referred to the clock pin of one core flop, not to the ideal
clock. We take the SoC's clock tree to be balanced to ours, so after clock
tree synthesis both ends of a port path see the same insertion delay at each
corner. Inputs have 706 ps maximum (30 % of the cycle) and 50 ps minimum
delay, and outputs 706 ps and 20 ps.

| unit | size | RTL | cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | unrouted | DRC | hours | peak GB | result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| forward | full | release | 11,864 | +10.4 | +50.2 | +452.5 | +16.3 | 0 | 0 | 0.98 | 9.1 | passes |
| ingress | `PORT_INDEX 0` (one port) | release | 24,784 | +628.5 | +66.5 | +856.5 | +5.3 | 0 | 0 | 0.81 | 6.2 | passes |
| clock | full | previous landing, same synthesized logic | 9,258 | +36.6 | +74.8 | +899.8 | +42.0 | 0 | 0 | 0.75 | 2.8 | passes |
| regs | `NUM_PORTS 2` | earlier | 31,336 | | | | | | | 0.3 | 1.0 | stopped in placement |
| bufmgr, protocol, compress, egress | | | | | | | | | | | | not run |

The forwarding and ingress units were laid out on commit b7f2bc3 with
`make pnr UNIT=<name> PNR_CORES=3`, the two side by side on an 8-core
machine. Their RTL is that of the release: the later commits change only
the other units and a constant of `rtl/fl_pkg.sv` that only the compression
engine reads. The clock unit was laid out in the previous landing with
this config and power grid. Since then only its assertions have changed,
which synthesis does not see. Forward's
setup margin at WC is thin (+10.4 ps, against +49.1 ps in an earlier run of
the same config before its check took the bank from the frame).

Detailed routing time and memory follow die area rather than cell count.
The platform's power grid joined the M1 and M2 rails with a cut at almost
every track, and those cuts set the router's memory, so the rails are joined
every 1.08 um (`syn/pnr_pdn.tcl`). The RAM macros with their 5 um halos fill
about 80 % of the core of the forwarding and register units, so each of
their router runs needs about 10 GB.

#### Gate level (`make gls`)

The netlist is rewritten before simulation (`dv/gls/fl_gls_netlist.py`):
every combinational cell becomes one assignment with the function from the
PDK's liberty files, and the flops of a module share one always block. The
runs are zero-delay, without SDF. The netlist is that of the `make synth`
run above (commit 93198bf, the release's RTL), and the steps ran beside the
2-core `.ci/run` on the machine's other cores.

| step | result | time | peak memory |
|---|---|---|---|
| `make gls-rams` | RAM macro models against the wrappers: 34,197 reads, no mismatch | under a minute | 0.3 GB |
| `make gls-x` | from X in Icarus, `o_rx_tready`, `o_tx_tvalid`, `o_pready`, `o_pslverr`, `o_sync_valid` and `o_irq` known in every one of 6,001 samples after reset | 4.3 min compile, 4.7 min run | 5.6 GB |
| `make gls-test` (`tt_basic`) | passes: 327 of 327 copies, worst TT start 1 cycle, 7 predicted drops | 9 min Verilator, 3 min C++ (6 jobs), 18 min run | 7.5 GB |

Tests that use the testbench backdoor (`top/counter_saturation`,
`top/timer_carry` and the stall tests) cannot run on the netlist, because
the registers they write are gone after synthesis.

#### Protocol models (`make model`)

Both Murphi models finish with no error on the release commit 44e71b8: the
cold-start model explores 554,689 states in 11 s and the cell-ownership
model 8,928 states in 1 s. What they check and leave out is in
[doc/models.rst](doc/models.rst).

#### Formal proofs (`make formal-ci`)

Every proof runs in CI with a limit of 900 CPU-s per solver process, and a
limit hit fails it. Each property also runs as concurrent SVA in the unit
testbench builds. CPU times are the `time formal <proof>` lines of the
`.ci/run` of commit 44e71b8.

| proof | size or depth | method | CPU-s | result |
|---|---|---|---|---|
| `fifo` | depth 4 and 3 | abc pdr, cover | 2 | pass |
| `rr_arb` | 8, 9 and 18 requesters | abc pdr, cover | 16 | pass |
| `buf_free` | induction depth 3 | k-induction, cover | 22 | pass |
| `buf_release` | induction depth 2 | k-induction, cover | 157 | pass |
| `cmp_fta` | induction depth 7 | k-induction, cover | 12 | pass |
| `cmp_slots` | induction depth 4, cover depth 14 | k-induction, cover | 13 | pass |
| `regs_tbl` | | abc pdr, cover | 8 | pass |
| `prot_order` | 6 entries, 8 data bits, depth 3 | k-induction, cover | 191 | pass |
| `permq` | 8 entries, depth 3 | k-induction, cover | 34 | pass |

The permanence queue is proved at 8 of its 32 entries, and the buffer
manager's link chain is left out of the ownership proof; the reasons are in
the known issues.

#### Mutants (`make mutants-ci`)

30 one-line faults are drawn in `dv/mutants/mutants.tsv` (deliberate test
bugs, applied to a copy of the RTL). Each suite gets one copy with all of
its rows, built once at -O1, and `+mutant=<row>` makes one row active at a
time, so a mutant costs one run of its test. 28 rows are killed by their own
test or by a second test named in the table, M24 is shown equivalent (its
flag has no reader but an assertion), and M05 is waived with its reason in
the table. M29, the carry out of the free-running timer's middle word, is
killed by `top/timer_carry`, which presets the timer through the testbench
backdoor. In the `.ci/run` of commit 44e71b8 the whole run took 358 s and
646 CPU-s.

## Foula-TSN

Foula-TSN is an eight-port 10 Gb/s store-and-forward Ethernet bridge core
with its own MACs, frame preemption (the MAC merge sublayer of IEEE 802.3
clause 99), time-aware gates with hold and release (IEEE 802.1Q) and frame
replication and elimination (IEEE 802.1CB). Each port is an XGMII word
stream behind a 10GBASE-R PCS. The core runs on one 425 MHz clock, has no
clock-domain crossing and targets ASAP7. It claims conformance to none of
the standards it follows.

```
 XGMII rx  +-----------+ 2 streams +---------------+ lookup  +---------------+
 [0..7] -->| fl_tsn_rx |---------->| fl_tsn_ingress|<------->| fl_tsn_forward|
           |  MAC merge|           |   x8          |         | VLAN, FDB,    |
           +-----------+           +---------------+         | stream id     |
            verify | link              | rows   | commit     +---------------+
                   v                   v        v
           +-----------+        +-------------+  +-------------+
 XGMII tx  | fl_tsn_tx |        |fl_tsn_bufmgr|<-| fl_tsn_frer |  stream table,
 [0..7] <--| MAC merge |        | 4 banks     |  | generators, |  recovery
           +-----------+        +-------------+  +-------------+
              ^ express,          | descriptors, rows
              | preemptable, hold v
           +--------------------------------+        +-------------+
           | fl_tsn_egress                  |<-------| fl_tsn_regs |<-- APB4
           | class queues, gates, readers   | config | windows,    |--> irq
           +--------------------------------+        | counters    |
                                                     +-------------+
```

### Features

- Eight ports with their own receive and transmit MACs: start on lane 0 or
  4, the deficit idle count, link fault response, FCS check and
  generation, padding.
- MAC merge on every port: express and preemptable MACs, preemption at
  8-byte points with addFragSize 0 to 3, reassembly with frame and
  fragment counts and mCRC, verify and respond, hold, and every receive
  error dropped and counted under its own reason.
- VLAN table of 4,096 entries, a 4,096-entry filtering database in 1,024
  buckets of four ways with insert and delete commands, null stream
  identification, flooding or dropping of unknown destinations.
- 256 KiB shared buffer in 2,048 cells of 128 bytes over four banks, with
  quotas per ingress port and per egress port and class, and a reserve for
  express classes.
- Eight class queues per port with strict priority, queueMaxSDU, and
  express and preemptable readers with R-TAG insertion and removal.
- Stream table, 256 sequence generators and 256 recovery instances.
- Time-aware gate control lists of 256 entries per port.
- Per-port and MAC merge counters, table windows and an interrupt over
  APB4.

The specification is [doc/tsn/interface.rst](doc/tsn/interface.rst) with
the register map [doc/tsn/registers.rst](doc/tsn/registers.rst), the
contracts between units are in
[doc/tsn/microarchitecture.rst](doc/tsn/microarchitecture.rst), and
software uses [sw/fl_tsn_regs.h](sw/fl_tsn_regs.h). What is not built or
not met is in [doc/tsn/known_issues.rst](doc/tsn/known_issues.rst), and the
review of the plan in [doc/tsn/design_review.rst](doc/tsn/design_review.rst).

### Building and testing

`make tsn-ci` runs the block's share of `make ci`: `tsn-lint` (Verilator
`-Wall` and slang on `rtl/tsn/fl_tsn.f`), `tsn-elab` (Yosys, no latch,
loop, undriven or multiply driven net), `tsn-test` (the top-level suite in
`dv/tsn/tb/tests.txt` and every unit bench in `dv/tsn/unit/*/tests.txt`)
and `tsn-mutants-ci`. Failing tests listed in
[doc/tsn/known_issues.rst](doc/tsn/known_issues.rst) do not fail the run.
`make tsn-model` runs the two Murphi models outside CI (Debian's
`rumur`). How the block is verified is in
[doc/tsn/verification.rst](doc/tsn/verification.rst), and the models in
[doc/tsn/models.rst](doc/tsn/models.rst).

### Measured results

Figures come from the Foula-TSN stages of the 2-core `.ci/run` of commit
92210d1 (see Foula-TTE's CI time), unless a row says otherwise. Later
commits change only documentation.

| suite | tests | result |
|---|---|---|
| top level (`tsn_top`) | 69 | 65 pass, 4 fail (listed) |
| unit: receive and transmit MACs (`tsn_mac`) | 26 | all pass |
| unit: ingress and forwarding (`tsn_fwd`) | 9 | all pass |
| unit: buffer manager (`tsn_bufmgr`) | 13 | all pass |
| unit: egress with the gate engine (`tsn_egress`) | 24 | all pass |
| unit: FRER commit path (`tsn_frer`) | 8 | all pass |
| unit: sequence recovery (`tsn_frer_rcvy`) | 13 | all pass |
| unit: registers (`tsn_regs`) | 11 | all pass |

The four failures are two bench faults in the quota tests, whose drain ends
while copies are still queued, and a DISCARDED count of one recovery
instance that disagrees with the model in the two FRER tests. Each is in
the known issues with what was found.

| figure | test | measured | target |
|---|---|---|---|
| sustained throughput, every port at the line rate, 64, 65, 66, 67, 128, 256, 512, 1,024 and 1,528 bytes and a random mix, preemption off | `tsn_top/throughput_*`, `tsn_top/throughput_mix` | no loss, output lag steady within 16 cycles | no loss |
| sustained throughput with preemption active at the load of the review's N3 case, and with R-TAG removal | `tsn_top/throughput_preempt`, `tsn_top/throughput_rtag` | no loss, lag steady | no loss |
| latency at an idle output, last receive word to first transmit word | `tsn_top/latency` | within the bound (36 cycles for a class 7 frame in `tsn_top/express_wait`) | 128 cycles |
| express wait behind preemptable frames, whole core, addFragSize 0 | `tsn_top/express_wait` | 23 cycles (54 ns) beyond the idle latency | 162 ns |
| express wait with preemption off, whole core | `tsn_top/express_wait_off` | 521 cycles (1,226 ns) beyond the idle latency | 1,282.8 ns |
| express wait behind preemptable frames, the MACs alone, addFragSize 0, 1, 2, 3 | `tsn_mac/latency_0` to `latency_3` | 120.0, 171.8, 218.8, 270.6 ns | 162.0, 213.2, 264.4, 315.6 ns |
| express wait with preemption off, the MACs alone | `tsn_mac/latency_off` | 1,242.4 ns | 1,282.8 ns |
| MAC merge link model with the egress readers | `make tsn-model` of commit f42e0d5 (the models of 92210d1), `mac_merge` | no error, 13,484,235 states | |
| recovery pipeline model | `make tsn-model` of commit f42e0d5, `frer_recovery` | no error, 517,539 states | |
| mutants, 30 rows | `make tsn-mutants-ci` | 23 killed (three by a second test), 3 shown equivalent with eqy (rerun on the receiver of 92210d1 by `make tsn-mutants-equiv`), 2 waived, 2 survivors listed (M04, M15); 400 CPU-s | |

No synthesis or layout of Foula-TSN has been run, so the 425 MHz target is
not measured. Its stages took 1,458 CPU-s of the 2-core `.ci/run`, against
a share of 2,400.
