# Foula-TTE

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

## Features

- Eight 64-bit AXI4-Stream ingress and egress ports behind 10GBASE-R MACs.
- TT, RC and BE classes on 4,096 virtual links, each bound to its ingress port
  and, for protocol control frames, to the SM bit it may carry.
- TT frames at their instants from a double-banked 512-entry schedule per
  port, with receive windows banked alongside and swapped at the cluster-cycle
  boundary.
- 1,024 GCRA policers with 64-bit theoretical arrival times.
- 128 KiB shared buffer in 256-byte cells over four banks, per-port, per-class
  and per-link quotas and a reserved TT pool.
- Strict-priority RC, deficit round robin BE, length-aware guard band.
- Transparent clock with per-port static delay.
- Clock synchronization after *Analysis of fault-tolerant methods for clock
  synchronization in time-triggered Ethernet* (Computer Engineering and
  Design, 2015): permanence, compression with the fault-tolerant average,
  acceptance windows, cold start and clique detection, standard and high
  integrity.

The specification is [doc/interface.rst](doc/interface.rst). The contracts
between units are in [doc/microarchitecture.rst](doc/microarchitecture.rst).
Software uses [sw/fl_tte_regs.h](sw/fl_tte_regs.h).

## Building and testing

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
CPU seconds. Other targets: `make model` (protocol models, needs
Debian's `rumur`), `make synth`, `make synth-unit UNIT=<name>`, `make pnr
UNIT=<name>`, `make gls`, `make formal`, `make mutants`, `make
coverage-report COVER_DAT=<dir>`. How coverage is taken is in
[doc/verification.rst](doc/verification.rst).

## Release 1.0 status

The register map reports version 1.0. Every feature of the specification is
built, and the known issues list no data corruption and no hang. The release
checks were run from fresh clones, and not all of them pass:

| check | how it was run | result |
|---|---|---|
| `.ci/run` | fresh clone, empty HOME, 8 cores | passes (lint, elab, 124 tests, coverage, 30 mutants, nine proofs) |
| `make synth` | fresh clone, RTL of this landing but for one gate in the protocol state machine | 945,127 cells, 266 RAM macros, +497.5 ps at WC |
| `make pnr` | each unit from a fresh clone, one or two at a time | the clock unit passes (run on the previous landing's RTL and config, not repeated); the other units have not finished (see Layout) |
| `make gls` | this landing's netlist, one step at a time | passes: RAM model check, reset from X and `tt_basic` on the netlist |

Layout is the open item: detailed routing of the units with RAM macros
needs more memory than a 24 GB machine gives two runs at a time.

## Measured results

Figures below were measured on the RTL of this landing unless a row says
otherwise. Each names the make target that produced it. Targets that have
not been met or measured are in [doc/known_issues.rst](doc/known_issues.rst).

### Tests (`make test`)

| suite | tests | result |
|---|---|---|
| unit: buffer manager | 10 | all pass |
| unit: compression engine | 12 | all pass |
| unit: protocol state machine | 24 | all pass |
| top level | 61 | all pass |
| cluster (six cores) | 17 | all pass |

Figures from the top-level tests (each test prints a `RESULT` line):

| figure | test | measured | target |
|---|---|---|---|
| worst TT start offset under flood | `top/flood` | 0 cycles | 16 cycles |
| worst TT start offset, flood with corrections of up to ±Π near instants | `top/guard_correction` | 1 cycle | 16 cycles |
| worst TT start offset, swap to a new bank with an instant at offset 0 under flood | `top/swap_flood` | 1 cycle | 16 cycles |
| TT frames lost, conforming RC frames dropped under flood | `top/flood`, `top/guard_correction` | 0, 0 | 0, 0 |
| eight ports at line rate, 1,514-byte frames | `top/throughput_fixed` | 66.2 Gb/s egress payload, no loss | no loss |
| eight ports at line rate, 60 to 1,514 bytes | `top/throughput_mix` | 68.2 Gb/s egress payload, no loss | no loss |
| eight ports of back-to-back 60-byte frames | `top/line_rate_min` | 54.5 Gb/s egress payload, no loss | no loss |

### Cluster (`make test`, suite `cluster`)

Six full cores (four SMs, two CMs, f = 1) over the C link model, with the
reference's drift rates from -2.5e-4 to 2.5e-4, per-link delays of 0.5 to
25 us in the static-delay registers, a 100 us integration cycle and 32
integration cycles after every fault-free node has reached SYNC. Every
dispatch time and correction step matched the synchronizer model to 0.0 ns,
and `o_sync_time` matched it within the specification's 4 ns (worst 3.3 ns).

| test | worst pairwise offset among fault-free nodes | target | faulty node |
|---|---|---|---|
| `cluster/exp1` (no fault) | 53 ns | 1 us | |
| `cluster/exp2` (silent SM, restarts) | 55 ns | 1 us | |
| `cluster/exp3` (inconsistent omission) | 53 ns | 1 us | |
| `cluster/exp4` (correction fault of 21 x 50 ns, standard) | 53 ns | 1 us | SM3 back within precision two cycles after each fault (cycles 14, 16, 18) |
| `cluster/exp5` (exp3 and exp4 faults, high integrity) | 53 ns | 1 us | SM3 back within precision in the next cycle (13, 15, 17) |
| `cluster/exp5_standard` (the same faults, standard) | 53 ns | none claimed | SM3 detects a clique and is back two cycles after each fault |
| `cluster/exp6` (exp2, exp3 and exp5 faults together) | 55 ns | 1 us | SM3 back in the next cycle (13, 15, 17) |
| `cluster/rate_correction` (no fault, rate correction on with RATE.SHIFT 5) | 53 ns (10 ns over the last 16 cycles) | 1 us | every node's rate within 2e-8 of the cluster's after 24 cycles |

The review cases (`babbling_sm`, `relayed_cs_two_hops`, `lying_cluster_time`,
`lying_cm`, `staggered_power_up`, `clock_offset_seconds`, `cm_rejoin`,
`remnant`, `cold_start`) pass with the same worst offset (49 to 53 ns).

Cost, measured in the `.ci/run` below (`make test`, on an 8-core machine
that was also running layout and gate-level jobs):

| test | cluster cycles | CPU-seconds |
|---|---|---|
| each of `exp1` to `exp6`, `exp5_standard`, `rate_correction` | 1,451,542 | 471 to 506 |
| `remnant` | 913,942 | 285 |
| `babbling_sm`, `relayed_cs_two_hops`, `lying_cluster_time`, `lying_cm`, `staggered_power_up`, `cm_rejoin` | 720,742 | 217 to 230 |
| `clock_offset_seconds` | 601,542 | 197 |
| `cold_start` | 380,742 | 119 |
| suite | | 5,803 |

The same binary costs about 40 % more CPU per cycle at a load of 15 to 19
than at 10, so these figures depend on the machine's load.

### CI time (`.ci/run`)

| run | machine | tests | wall | CPU-seconds | result |
|---|---|---|---|---|---|
| this landing, fresh clone, empty HOME | 8 cores, shared with a layout and a gate-level run (load 4 to 8 besides CI) | 124 | 2,135 s (36 min) | 10,292 | passes |
| an earlier commit of this landing (same RTL and tests), the same way | 8 cores, shared with layout and gate-level runs (load 7 to 15 besides CI) | 124 | 2,560 s (43 min) | 10,157 | passes |
| previous landing, fresh clone, empty HOME, pinned to 2 cores with all other work kept off them | 2 cores | 109 | 5,286 s (88 min) | | passes |

In the first run the test stage took 1,373 s and 6,494 CPU-s, the
simulation builds about 2,400 CPU-s and the mutants 269 s, and the proofs ran
beside the cluster tests. On 2 cores this landing is projected at about 90
to 95 minutes from the 2-core run and the 10 % more CPU of this landing.

### Synthesis (`make synth`, ASAP7, slow corner WC, 425 MHz)

Post-synthesis static timing before placement at WC with an ideal clock and
no wire parasitics, with the RAM arrays mapped to the PDK's fakeram and
fakeregfile macros. Paths from `i_rst_n` are not timed before placement,
because the top-level reset net is unbuffered there (set `FL_TIME_RESET=1`
to time them). Both synthesis targets end with `syn/report_synth.py`, which
splits a run by unit and submodule, counts flops by name in the netlist and
classes each register by its declaration.

The whole-design run below is of this landing's RTL except the last change
to the protocol state machine (a new correction marker waits for the last
one, one gate). It took 80 minutes of synthesis and 22 minutes of timing
reports with 2 cores on a loaded machine, with 5.5 GB peak.

| unit | cells | flops | RAM macros | area (um2) | flop area (um2) |
|---|---|---|---|---|---|
| fl_egress | 365,716 | 50,925 | 92 | 86,566 | 18,562 |
| fl_ingress (eight ports) | 189,016 | 37,079 | 32 | 34,303 | 13,515 |
| fl_compress | 105,947 | 27,030 | 0 | 17,397 | 9,852 |
| fl_protocol | 95,078 | 19,636 | 0 | 14,717 | 7,157 |
| fl_regs | 82,784 | 9,083 | 32 | 19,023 | 3,311 |
| fl_bufmgr | 64,062 | 4,156 | 76 | 67,767 | 1,515 |
| fl_forward | 10,693 | 1,088 | 34 | 21,439 | 397 |
| fl_clock | 9,522 | 1,200 | 0 | 1,324 | 437 |
| fl_tte top level (with flattened ingress FIFOs) | 22,309 | 4,900 | 0 | 3,314 | 1,786 |
| whole design | 945,127 | 155,097 | 266 | 265,850 | 56,532 |

The whole design meets 425 MHz at WC before placement with +497.5 ps
(minimum period 1,855 ps). The worst path runs from a register-block
configuration flop to an egress deficit counter. The worst hold check at BC
with the ideal clock is -1.7 ps, into the read address of an egress
release-queue register file (the register file's 50 ps hold time against an
ideal clock), which clock tree synthesis and hold repair in layout address.

The largest flop groups:

| unit | register | bits | contents |
|---|---|---|---|
| fl_compress | `u_sorter` `data_r`, `tag_r` | 15,360 + 2,910 | sorting network stages |
| fl_egress | `u_reader` `stage_word_r` | 8 x 1,536 | three prefetched words for the TT and the queue stage |
| fl_ingress | `u_frame_fifo`, `u_word_fifo` | 8 x (1,344 + 1,296) | frame summaries and words, four entries each |
| fl_egress | `u_reader` `fifo_r` | 8 x 1,024 | active frame word FIFO, four entries |
| fl_egress | `u_pcf_queue` | 8 x 688 | PCF descriptor queue, four entries |
| fl_regs | `u_port_drops` `count_r` | 4,608 | 144 drop counters of 32 bits |
| fl_compress | `pts_r` | 4,096 | 32 points of each of four compression processes |
| fl_protocol | `u_permq.u_order` `data_r` | 3,729 | permanence queue payload, 33 entries |

None of these can go into a RAM wrapper as it stands. The FIFOs are four
entries deep and show-ahead, and at that size the wrapper keeps them in flops
(its macro threshold is 4,096 bits). The other groups are read or written
several times per cycle. The per-port drop counters could move only with two
RAM banks, update queues and read wait states (see the known issues).

Each unit alone (`make synth-unit UNIT=<name>`), where the ingress row is one
port. Rows marked "earlier" were run before this landing's changes to that
unit.

| design | RTL | cells | flops | macros | area (um2) | worst setup slack (ps) | worst path |
|---|---|---|---|---|---|---|---|
| fl_bufmgr | earlier | 64,150 | 4,234 | 76 | 67,669 | +131 | `i_rd` to `o_wr_ready` |
| fl_clock | this landing | 9,258 | 1,200 | 0 | 1,294 | +221 | `i_step_valid` to the addend register |
| fl_compress | earlier | 102,666 | | 0 | 16,970 | +860 | `i_rec` to the first record stage |
| fl_egress | earlier | 324,314 | | 88 | 80,549 | +71 | `i_tbl_valid` to the schedule RAM |
| fl_forward | this landing | 11,898 | 1,173 | 34 | 21,499 | +153 | `i_tbl_valid` to `o_lkup_ready` |
| fl_ingress (one port) | earlier | 24,553 | 5,118 | 4 | 4,518 | +865 | `i_init_done` to `o_rx_tready` |
| fl_protocol | earlier | 79,861 | 17,346 | 0 | 12,457 | +52 | `i_pcf_valid[0]` to `o_pcf_ready[7]` |
| fl_regs | earlier | 90,038 | | 32 | 20,436 | +670 | `i_paddr` to `o_prdata` |

At the reduced layout sizes (`make synth-unit` with the sizes in
`syn/config.mk`): egress at one port 47,631 cells and +376 ps, bufmgr at two
ports 31,483 cells and +379 ps, regs at two ports 25,736 cells and +906 ps
(31,336 cells and +873 ps after the event gating, with memory inference on),
compress at 8 points 25,883 cells and +874 ps, protocol at 4 permanence
entries 43,316 cells and +109 ps.

### Coverage (`make coverage`)

Line and branch coverage of the RTL and the test plan's 132 cover points,
over the unit and top-level suites, from the `.ci/run` above. The cluster
bench is built without coverage in CI, because coverage costs it about 44 %
more CPU even when limited to the synchronization units (see the known
issues).

| run | lines | branches | cover points |
|---|---|---|---|
| unit and top-level suites | 97.7 % | 97.9 % | 128 of 132 |

Of the four missed points, three are queues shown unable to fill by design
and one needs a MAC that breaks the inter-frame gap. Each is listed with its
reason in the known issues.

### Layout (`make pnr`)

`make pnr UNIT=<name>` takes one unit alone through the OpenROAD flow for
ASAP7 at 425 MHz with the one config (`syn/config.mk`) and SDC
(`syn/constraint.sdc`), timed at WC and BC. `syn/check_pnr.py` fails on a
negative setup or hold slack at either corner, an unrouted net, a router DRC
violation, a missing report, or a slack of a whole period or more (nothing
timed).

Port delays are referred to the clock pin of one core flop, not to the ideal
clock. We take the SoC's clock tree to be balanced to ours, so after clock
tree synthesis both ends of a port path see the same insertion delay at each
corner. A virtual clock with one latency cannot follow the corner, because
the forwarding unit's tree has about 540 ps of insertion delay at WC and
360 ps at BC. Inputs have 706 ps maximum (30 % of the cycle) and 50 ps
minimum delay, and outputs 706 ps and 20 ps.

Units past about 40,000 cells are laid out at a reduced size set in
`syn/config.mk`. Cells are counted by the layout run's own synthesis.

| unit | size in layout | cells at that size | cells at full size |
|---|---|---|---|
| clock | full | 9,258 | 9,258 |
| forward | full | 11,898 | 11,898 |
| ingress | one port (`PORT_INDEX 0`) | 24,553 | one instance per port |
| regs | `NUM_PORTS 2` | 31,336 | 90,038 |
| bufmgr | `NUM_PORTS 2` | 31,483 | 64,150 |
| compress | `NUM_PTS 8` | 26,521 | 102,666 |
| protocol | `PERMQ_DEPTH 4`, `CMPQ_DEPTH 2` | 43,316 | 79,861 |
| egress | `NUM_PORTS 1` | 47,631 | 324,314 |

| unit | size | cells | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | unrouted | DRC | hours | peak GB | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| clock | full | 9,258 | +36.6 | +74.8 | +899.8 | +42.0 | 0 | 0 | 1.15 | 3.4 | passes |
| forward | full | 11,898 | | | | | | | 1.4 | 8.7 | stopped in detailed routing |

Only the clock unit has passed. The forwarding unit now gets through global
routing with no overflow, because its RAM macros keep 5 um clear on each
side (at 2 um it overflowed in the channels between macro columns). Its
setup slack after global routing is +11.6 ps at WC. Detailed routing then
stalled in its first pass at 8.7 GB with one thread busy, and the run was
stopped. The macros sit against the die edges and block M1 to M4, so about
300 of the unit's 3,579 port pins, which were placed on M4 at the sides,
had to climb to M5 inside the halo. The side pins of this unit are now on
M6. With them the first pass reached 20 % in 9 minutes with no violation,
but its memory grew by about 1 GB a minute to 12.9 GB, and that run was
stopped as well.

The register unit (two ports) and the compression unit (8 points) reach
detailed routing with no global routing overflow and a WC setup slack of
+284 ps and +584 ps after global routing. The compression unit's detailed
routing went from 4,082 violations after its first pass to 555 after its
second, at 9.8 GB, and had not finished when these notes were written. Detailed routing needs far more
memory than the earlier stages (the register unit passed 10 GB at 20 % of
its first pass), so the remaining runs go one at a time.
Ingress, buffer manager, protocol and egress have not been laid out yet
(see the known issues).

### Gate level (`make gls`)

The netlist is rewritten before simulation (`dv/gls/fl_gls_netlist.py`):
every combinational cell becomes one assignment with the function from the
PDK's liberty files, and the flops of a module share one always block. The
runs are zero-delay, without SDF.

| step | netlist | result | time | peak memory |
|---|---|---|---|---|
| `make gls-rams` | RAM macro models against the wrappers | 34,197 reads, no mismatch | 43 s | 0.3 GB |
| `make gls-x` | this landing's (944,861 cells) | from X in Icarus, `o_rx_tready`, `o_tx_tvalid`, `o_pready`, `o_pslverr`, `o_sync_valid` and `o_irq` known in every one of 6,000 cycles after reset | 15 min compile, 9 min run | 5.3 GB |
| `make gls-test` (`tt_basic`) | this landing's (944,861 cells) | passes: 327 of 327 copies, worst TT start 1 cycle, 7 predicted drops | 10 min Verilator, 12 min C++ (3 jobs), 22 min run | 7.2 GB |

Each step was run on its own on a machine shared with layout runs. Tests that use the testbench backdoor cannot run on the
netlist, because the registers it writes are gone after synthesis.

### Protocol models (`make model`)

Both Murphi models finish with no error: the cold-start model in about 45 s
and the cell-ownership model in about 15 s (earlier landing). What they check
and leave out is in [doc/models.rst](doc/models.rst).

### Formal proofs (`make formal-ci`)

Every proof runs in CI with a limit of 900 CPU-s per solver process, and a
limit hit fails it. Each property also runs as concurrent SVA in the unit
testbench builds. CPU times are the `time formal <proof>` lines of the
`.ci/run` above, on a loaded 8-core machine.

| proof | size or depth | method | CPU-s | result |
|---|---|---|---|---|
| `fifo` | depth 4 and 3 | abc pdr, cover | 3 | pass |
| `rr_arb` | 8, 9 and 18 requesters | abc pdr, cover | 32 | pass |
| `buf_free` | induction depth 3 | k-induction, cover | 34 | pass |
| `buf_release` | induction depth 2 | k-induction, cover | 287 | pass |
| `cmp_fta` | induction depth 7 | k-induction, cover | 15 | pass |
| `cmp_slots` | induction depth 4 | k-induction, cover | 19 | pass |
| `regs_tbl` | | abc pdr, cover | 14 | pass |
| `prot_order` | 6 entries, 8 data bits, depth 3 | k-induction, cover | 330 | pass |
| `permq` | 8 entries, depth 3 | k-induction, cover | 49 | pass |

The permanence queue is proved at 8 of its 32 entries, and the buffer
manager's link chain is left out of the ownership proof; the reasons are in
the known issues.

### Mutants (`make mutants-ci`)

30 one-line faults are drawn in `dv/mutants/mutants.tsv` (deliberate test
bugs, applied to a copy of the RTL). Each suite gets one copy with all of
its rows, built once at -O1, and `+mutant=<row>` makes one row active at a
time, so a mutant costs one run of its test. 27 rows are killed by their own
test or by a second test named in the table, M24 is shown equivalent (its
flag has no reader but an assertion), and M05 and M29 are waived with their
reasons in the table. In the `.ci/run` above the whole run took 288 s and
684 CPU-s.
