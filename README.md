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
C compiler. The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the whole design), `elab`
(Yosys elaboration, no latch, loop or multiply driven net) and `test` (unit,
top-level and cluster testbenches with assertions on, listed in
`dv/*/tests.txt` and `dv/unit/*/tests.txt`). Tests that fail and are listed in
[doc/known_issues.rst](doc/known_issues.rst) do not fail the run. Other
targets: `make model` (protocol models, needs Debian's `rumur`), `make synth`,
`make formal`, `make mutants`.

## Measured results

Figures below were measured on the RTL of this landing. Each names the
make target that produced it. Targets that have not been met or measured are
in [doc/known_issues.rst](doc/known_issues.rst).

### Synthesis (`make synth`, ASAP7, slow corner WC, 425 MHz)

Post-synthesis static timing before placement at WC with an ideal clock and
no wire parasitics, with the RAM arrays mapped to the PDK's fakeram and
fakeregfile macros. Paths from `i_rst_n` are not timed before placement,
because the top-level reset net is unbuffered there (set `FL_TIME_RESET=1`
to time them). Hold is met at BC (worst +7 ps). The whole design keeps its
hierarchy and took about 85 minutes to synthesize. Unit runs take
their unit alone (`make synth-unit UNIT=<name>`); the ingress row is one port.

| design | cells | macros | area (um2) | worst setup slack (ps) | worst path |
|---|---|---|---|---|---|
| fl_bufmgr | 63,840 | 76 | 67,753 | +137 | `i_rd` to `o_wr_ready` |
| fl_clock | 9,599 | 0 | 1,329 | +285 | `i_load_valid` to the addend register |
| fl_compress | 102,834 | 0 | 16,982 | +868 | `i_rec` to the first record stage |
| fl_egress | 303,274 | 80 | 75,391 | +158 | `i_tbl_valid` to a schedule RAM row select |
| fl_forward | 11,930 | 34 | 21,500 | +235 | `i_tbl_valid` to `o_lkup_ready` |
| fl_ingress (one port) | 24,955 | 4 | 4,708 | +863 | `i_rst_n` to `o_rx_tready` |
| fl_protocol | 79,772 | 0 | 12,501 | -54 | `i_free_time` to `o_load` |
| fl_regs | 70,420 | 32 | 18,312 | -12 | link-drop arbiter to the read index |
| fl_tte | 893,622 | 254 | 258,008 | -610 | link-drop queue count to the read index |

The whole design misses 425 MHz at the slow corner by 610 ps: all 36
failing endpoints are on one path in the register block's per-link drop
counters, where the arbiter drives the read address of 32 macros in one
cycle. The protocol unit alone misses by 54 ps on a port-to-port path that
passes inside the whole design. The ingress and whole-design runs predate a
fix to the RAM wrapper for arrays shallower than 128 words, and used an
option that tied the extra address bit to zero.
Both are listed as known issues. No layout has been run.

### Tests (`make test`)

| suite | tests | result |
|---|---|---|
| unit: buffer manager | 9 | all pass |
| unit: compression engine | 12 | all pass |
| unit: protocol state machine | 13 | all pass |
| top level | 30 | all pass |
| cluster (six cores) | 14 | not run to completion, see the known issues |

Other figures from the top-level tests:

- Flood isolation (`top/flood`, `top/swap_flood`): every TT frame started
  within 1 cycle of its instant on `o_sync_time`, against the 16-cycle
  target, with seven ports flooding BE and out-of-contract RC. No TT frame and
  no conforming RC frame was lost.
- Throughput (`top/throughput_fixed`, `top/throughput_mix`,
  `top/line_rate_min`): all eight ports at 10 Gb/s with 60- to 1,514-byte
  frames, no loss, and `o_rx_tready` never low after initialization.
- Simulation speed of one core (`top/throughput_mix`): 7,300 to 10,400 core
  cycles per CPU second. The six-core cluster ran at about 1,000 cluster
  cycles per wall-clock second on a loaded machine.
- Buffer bank arbitration (`bufmgr/full_rate`): 3.95 reads granted per cycle
  with every requester busy, worst read grant wait 10 cycles, 2 for TT reads.

### Protocol models (`make model`)

Both Murphi models finish with no error: the cold-start model in about 45 s
and the cell-ownership model in about 15 s. What they check and leave out is
in [doc/models.rst](doc/models.rst).

### Formal proofs (`make formal`)

Nine SymbiYosys proofs, 21 tasks, all pass in about 8 minutes: FIFO order and
no loss, arbiter progress, free-list and reference-count ownership in the
buffer manager, compression process bounds and the FTA bound, permanence
release order and occupancy (at 8 and 16 entries), and the register block's
table handshake. Each property also runs as concurrent SVA in Verilator.

### Mutants (`make mutants`)

30 one-line faults are drawn in `dv/mutants/mutants.tsv`. The 11 in units
with their own testbench were run: 10 killed, 1 on a line that has since
moved. The 19 in units tested at the top level have not been run.
