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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 and a
C++ compiler. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the whole design), `elab`
(Yosys elaboration, no latch, loop or multiply driven net), `test` (unit,
top-level and cluster testbenches with assertions on, listed in
`dv/*/tests.txt` and `dv/unit/*/tests.txt`) and `mutants-ci`. Tests that fail
and are listed in [doc/known_issues.rst](doc/known_issues.rst) do not fail
the run. Job counts come from `nproc`. Other targets: `make model` (protocol
models, needs Debian's `rumur`), `make synth`, `make synth-unit UNIT=<name>`,
`make pnr`, `make formal`, `make mutants`.

## Measured results

Figures below were measured on the RTL of this landing unless a row says
otherwise. Each names the make target that produced it. Targets that have
not been met or measured are in [doc/known_issues.rst](doc/known_issues.rst).

### Tests (`make test`)

| suite | tests | result |
|---|---|---|
| unit: buffer manager | 10 | all pass |
| unit: compression engine | 12 | all pass |
| unit: protocol state machine | 19 | all pass |
| top level | 36 | 34 pass, 2 listed as known failures |
| cluster (six cores) | 16 | all pass |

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

The review cases (`babbling_sm`, `relayed_cs_two_hops`, `lying_cluster_time`,
`lying_cm`, `staggered_power_up`, `clock_offset_seconds`, `cm_rejoin`,
`remnant`, `cold_start`) pass with the same worst offset (49 to 53 ns).

Cost, measured with six tests running at once on an 8-core machine (load
about 12), `python3 dv/run_tests.py --suite cluster --jobs 6`:

| test | cluster cycles | CPU-seconds | cluster cycles per CPU-second |
|---|---|---|---|
| each of `exp1` to `exp6`, `exp5_standard` | 1,451,542 | 516 to 580 | 2,500 to 2,810 |
| `remnant` | 913,942 | 354 | 2,580 |
| `babbling_sm`, `relayed_cs_two_hops`, `lying_cluster_time`, `lying_cm`, `staggered_power_up`, `cm_rejoin` | 720,742 | 272 to 287 | 2,500 to 2,650 |
| `clock_offset_seconds` | 601,542 | 236 | 2,540 |
| `cold_start` | 380,742 | 147 | 2,570 |
| suite | | 6,094 | |

The same binary costs about 40 % more CPU per cycle at a load of 15 to 19
than at 10, so figures depend on the machine's load. The previous landing ran
about 1,215 cluster cycles per second. The simulation builds take about 36
CPU-minutes (units, top and cluster). A full `.ci/run` in a fresh clone with
an empty HOME took 1,993 s (33 minutes) on 8 cores and passed, with the test
suites taking 1,118 s of it; that run predates the four protocol mutants,
which add a few minutes. On 2 cores `make ci` is projected from the same
parts at about 85 minutes; it has not been run there.


### Synthesis (`make synth`, ASAP7, slow corner WC, 425 MHz)

Post-synthesis static timing before placement at WC with an ideal clock and
no wire parasitics, with the RAM arrays mapped to the PDK's fakeram and
fakeregfile macros. Paths from `i_rst_n` are not timed before placement,
because the top-level reset net is unbuffered there (set `FL_TIME_RESET=1`
to time them). Unit runs take their unit alone (`make synth-unit
UNIT=<name>`); the ingress row is one port. Rows marked "earlier" were run on
the previous landing's RTL of that unit, whose logic changed little since.

| design | RTL | cells | macros | area (um2) | worst setup slack (ps) | worst path |
|---|---|---|---|---|---|---|
| fl_bufmgr | earlier | 63,840 | 76 | 67,753 | +137 | `i_rd` to `o_wr_ready` |
| fl_clock | earlier | 9,599 | 0 | 1,329 | +285 | `i_load_valid` to the addend register |
| fl_compress | this landing | 102,666 | 0 | 16,970 | +860 | `i_rec` to the first record stage |
| fl_egress | this landing, before the skipped-instant drop | 324,314 | 88 | 80,549 | +71 | `i_tbl_valid` to the schedule RAM |
| fl_forward | earlier | 11,930 | 34 | 21,500 | +235 | `i_tbl_valid` to `o_lkup_ready` |
| fl_ingress (one port) | earlier | 24,955 | 4 | 4,708 | +863 | `i_rst_n` to `o_rx_tready` |
| fl_protocol | this landing | not recorded | 0 | not recorded | +52 | `i_pcf_valid[0]` to `o_pcf_ready[7]` |
| fl_regs | this landing | 90,038 | 32 | 20,436 | +670 | `i_paddr` to `o_prdata` |
| fl_tte (whole design) | this landing | 946,702 | 262 | 264,653 | +566 | `u_egress/u_sched` init flag to a schedule RAM row select |

The whole design meets 425 MHz at WC before placement (minimum period
1,787 ps). The worst hold check at BC with the ideal clock is -1.7 ps, into
the read address of an egress release-queue register file. The whole design
kept its hierarchy and took about 75 minutes to synthesize.

Every unit also meets 425 MHz at WC on its own. The two paths that failed in
the previous landing are fixed in the RTL: the per-link drop counters
register their issue decision before the counter RAMs (regs -12 ps and the
whole design's -610 ps before), and the clock load between the protocol
engine and the clock is registered (protocol -54 ps before; the load path
now has +555 ps). The compression sorter's stage arrays are packed, so the
flow sees flops, not a memory. The register block grew by 19,600 cells with
the wider per-link drop queues.


### Layout (`make pnr`)

`make pnr` takes each unit alone through the OpenROAD flow with one config and
SDC, at WC and BC, and `syn/check_pnr.py` fails on any negative slack,
unrouted net, router DRC violation or missing report. No unit has finished
the flow yet: the clock unit reached detailed routing and the forwarding unit
global routing before the runs stopped. The units past 40,000 cells have no
parameter yet that reduces them. See the known issues.

### Protocol models (`make model`)

Both Murphi models finish with no error: the cold-start model in about 45 s
and the cell-ownership model in about 15 s (earlier landing). What they check
and leave out is in [doc/models.rst](doc/models.rst).

### Formal proofs (`make formal`)

Nine SymbiYosys proofs. The permanence queue proof passes at 8 entries
(k-induction, depth 3); at its real 32 entries the base case passes and
induction did not finish in 3,000 s. The permanence order proof passes. The
FIFO, arbiter, compression process and FTA proofs and the register table
proof pass on this landing's RTL. The buffer manager proofs were not re-run.
Each property also runs as concurrent SVA in Verilator (`make formal-sim`).
`make formal` is not yet part of `make ci`.

### Mutants (`make mutants`)

30 one-line faults are drawn in `dv/mutants/mutants.tsv`. Two protocol rows
whose lines changed were redrawn (`make mutants-draw`). The 12 rows in the
buffer manager, compression engine and protocol unit run in CI
(`make mutants-ci`) and are all killed. The 18 in units tested at the top
level have not been run.
