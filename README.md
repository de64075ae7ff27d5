# Texoma-DFA

Texoma-DFA is a multithreaded DFA regular-expression scan engine for a 100 Gb/s intrusion-prevention processor. SIMT clusters of 32 lanes walk DFA transition tables held in DRAM, one byte per lane step, behind a per-cluster L1, a shared L2 and an AXI4 DRAM master. A flow context manager keeps the state of up to 2^20 flows with up to four rule groups each, and a match unit turns accepting states into match events in per-flow order. Two rule-set versions are resident for hitless update. The inline variant takes packets on AXI4-Stream and releases each one, after its scan, with a verdict.

```
 AXI4-Stream in                                      AXI4-Stream out, events
      |                                                        ^
      v                                                        |
 +----------+  rows  +-------------+  rows  +------------------+--+
 | ingress  |------->| payload buf |------->| egress (inline)     |
 +----------+        +-------------+        +---------------------+
   | start ^ finish        | windows                  ^ events, done tokens
   v       |               v                          |
 +--------------+   +--------------------------+   +-------+
 | flow context |-->| clusters: lane queues,   |-->| match |
 | manager      |   | warp scheduler, operand  |   | unit  |
 +--------------+   | collector, transition    |   +-------+
   | contexts       | pipeline, L1, MSHRs      |       | match records
   |                +--------------------------+       |
   |                            | lines                v
   |                +-------------------------------------+
   |                | L2, 8 banks                         |
   v                +-------------------------------------+
 +-----------------------------------+    +----------------------+
 | AXI4 DRAM master, 128 read tags   |    | control, AXI4-Lite   |
 +-----------------------------------+    +----------------------+
```

## Features

These are built and run in the tests listed under Results:

- Two top levels around one shared core, `txd_core`. The inline top `txd_inline_top` takes packets on AXI4-Stream and releases each one after its scan with a verdict in TUSER and a stream of match events. The lookaside top `txd_lookaside_top` fetches descriptors from a submission ring, reads the payload by DMA on its own AXI4 master, and writes event and segment records to a completion ring with a phase bit and a coalesced interrupt.
- Ingress with 256-byte pages, a 4,096-entry pending-flow table that is the per-flow segment lock, and backpressure. Zero-length, malformed and oversize packets (and, in the lookaside variant, descriptors with a length or DMA error) are released in order with their flags.
- Flow context manager with an 8,192-entry context cache whose way state sits in RAMs, DRAM write-back, version binding and rebinding after a byte limit, and thread allocation by lane credits at more than one thread per cycle. The first COMMIT after reset clears the DRAM context array.
- Clusters with 32 thread entries per lane held in register files, eight warp slots with threshold switching and an oldest-first fallback, per-thread windows, and a six-stage step loop through a 64-bank L1 with same-word broadcast and 32 MSHRs with lane-waiter merging. Beside the L1, a hot-row table of 64 banks serves the steps from each group's start state and one named resting state, loaded by COMMIT.
- An eight-bank L2 with MSHRs that merge requests from every requester, and an AXI4 master with a shared pool of 128 read tags.
- A match unit that takes one accept record per cycle, merges the events of a flow's groups into nondecreasing end-offset order and emits a done token per segment, so segments are released in per-flow arrival order.
- Control with the full register map, a commit sequencer that loads the byte-class maps and hot rows into every cluster, slot retirement, interrupts, and statistics counters of traffic, errors, misses, conflicts, hot-row hits and stalls by cause (input held, output held, no ready warp, MSHRs full, L2 MSHRs full, DRAM read tags exhausted), with the lane counters also per cluster. The C register header is `sw/txd_regs.h`.
- RAM wrappers that build every array over 4,096 bits from the ASAP7 platform's RAM macros, with simulation models of the macros in `rtl/lib/macros/`, so the tests run the same tiling that synthesis gets.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `rtl/txd_core.f` lists the shared core, `rtl/txd_inline.f` and `rtl/txd_lookaside.f` the two shipped builds |
| `dv/` | Unit and top-level testbenches, reference model, table builder and test cases, mutant table |
| `formal/` | SymbiYosys proofs and their property modules |
| `model/` | Murphi protocol models |
| `doc/` | Specification, interface, verification plan, protocol models, design review |
| `syn/` | Timing constraints and the synthesis results of `make synth` |
| `sw/` | Register header |
| `tools/` | Commands of the simulator and synthesis tools, and their versions (`tools/README.rst`) |

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`, `make formal-ci`, `make mutants-ci` and `make coverage-ci`. `.ci/run` installs what is missing and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make test` | Every unit and top-level test of both variants (`ONLY="name ..."` picks some, `J=n` sets the parallel runs) |
| `make elab` | The synthesis tool's check of both builds for latches, loops and bad drivers |
| `make mutants-ci` | The planted faults of the units listed as in CI in `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator over the tests of `dv/coverage/tests.list`; `make coverage-ci` is its CI form, which lets a listed known failure pass |
| `make synth` | Synthesis of every shipped build at full size for ASAP7 at the slow corner, outside CI; its summary goes to `syn/results_<top>.txt` |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make formal-ci` | The SymbiYosys proofs and covers that fit the CI budget, three at a time, each under a 360 s timeout |
| `make formal` | Every SymbiYosys proof and cover, outside CI |
| `make mutants` | Every planted fault of the mutant table, outside CI |

On eight cores `.ci/run` takes about 45 minutes: lint, elaboration, the CI proofs and the 211 tests side by side about 27, then the mutants (about 7) beside the coverage runs (about 15). The unit tests and most top-level tests use one cluster of 32 lanes. The target tests, `top_progress`, `la_progress`, `top_counters_stall` and the synthesis use the full size. The simulator, synthesis tool and their versions are described in `tools/README.rst`.

## Results

Each figure was measured by the make target named beside it.

| Figure | Result | Target | Build | Measured by |
|---|---|---|---|---|
| Throughput, 32K-state groups, 200-cycle DRAM | 9.97 useful steps per cycle (15.9 Gb/s) | 62.5 steps per cycle | full size | `make test ONLY=top_throughput_full TEST_TIMEOUT=3600` |
| Lane utilization, regex tables that fit in L1 | 61.6% of issue slots useful (78.8 steps per cycle) | 70% | full size | `make test ONLY=top_utilization_full TEST_TIMEOUT=3600` |
| The same with 8 groups mixed | 61.0% | 70% | full size | `make test ONLY=top_utilization_mix_full TEST_TIMEOUT=3600` |
| Throughput on the lookaside top, 200-cycle host memory | 10.22 useful steps per cycle (16.3 Gb/s) | 62.5 steps per cycle | full size | `make test ONLY=la_throughput_full TEST_TIMEOUT=3600` |
| Lane utilization on the lookaside top | 57.4%, and 57.4% with 8 groups mixed | 70% | full size | `make test ONLY="la_utilization_full la_utilization_mix_full" TEST_TIMEOUT=3600` |
| Lane utilization, the same tables fed to one cluster | 79.0% useful | 70% | 1 cluster | `make test ONLY=cluster_hot_util` |
| The same with 8 groups, and with both slots | 78.7%, 79.6% | 70% | 1 cluster | `make test ONLY="cluster_hot_groups8 cluster_hot_two_slots"` |
| Longest wait of a ready thread for issue, random backpressure | 2 cycles (mean 1.0) | 4,096 cycles | full size | `make test ONLY=top_progress` |
| The same on the lookaside top, slow host and a full completion ring | 2 cycles (mean 1.0) | 4,096 cycles | full size | `make test ONLY=la_progress` |
| Warp slot loop, S0 to next S0 without a switch-out | 6 cycles at least | 6 cycles | 1 cluster | `make test ONLY=cluster_same_line` |
| Thread creation per cycle with work, context manager | 1.25 (two clusters), 1.22 (four) | 1 | unit | `make test ONLY="fcm_ctx_rate fcm_ctx_rate_four"` |
| Match unit intake per offered cycle | 1.000, and 1.005 with every flow in one bank | 1 | unit | `make test ONLY="match_intake_rate match_one_bank"` |
| Lookaside payload into the ingress, 200-cycle host memory | 36.1 bytes per cycle | 31.25 | unit | `make test ONLY=dma_rate` |
| Line and branch coverage of `rtl/`, the runs of `dv/coverage/tests.list` (inline top and unit testbenches) | 97.2% of lines, 94.6% of branches, 7 of 9 cover points | 90%, every cover point | 1 cluster and unit builds | `make coverage` |
| Synthesis of the whole inline top, slow corner | worst setup slack -55 ps by the layout estimate; 3.26 mm2 (1.58 mm2 of it in 6,388 macros), 11.7 M cells, 2.81 M flops, 18 minutes on 4 threads, 12 GB | 2,500 ps clock | full size | `make synth` (`syn/results_txd_inline_top.txt`) |
| Synthesis of one cluster alone, flat, slow corner | worst setup slack +72 ps by the layout estimate; 0.50 mm2, 2.64 M cells | 2,500 ps clock | one cluster, full size | `make synth-unit-txd_cluster` |
| Synthesis of one cluster, with the operand collector and the transition pipeline kept whole as in `make synth`, slow corner | worst setup slack +20 ps by the layout estimate of the whole cluster; -16.5 ps on the operand collector's own border; 0.50 mm2, 2.63 M cells, 648,000 flops | 2,500 ps clock | one cluster, full size | `make synth-txd_cluster FLIST_txd_cluster=rtl/txd_inline.f SYNTH_UNITS="txd_opcoll txd_xpipe"` |

`make model` passes its four models, as the Texoma-DFA protocol models document describes. They were rerun after the context manager moved its way state into RAMs: the context message model now marks a flow end at the segment start and writes an ended flow's context again after a write error, and a new cycle model checks the context lookup over its set row with the lagging drained-token count. The L1 cycle model took 296 seconds of its five minutes on a loaded machine. In its last full run `make formal` passed every proof and cover in 19 minutes, three at a time, except the match merge's bounded proof, which was stopped at 12 cycles and then passed at its present 11 in a run of its own (2 minutes). `make formal-ci` passed its 12 runs in 5 minutes. The lane-queue and MSHR proofs were rerun after those units changed for timing, and pass. Each proof, its depth and its time are listed in the Proofs and models section of the verification document. Of the 30 rows of the mutant table, 23 are killed by their tests, 5 are proved equivalent with eqy (M10, M16, M23, M30, M32), 2 are waived with their reasons (M05, M33) and none survive, so every unit's rows run in `make mutants-ci`.

## Known issues

Each line is a test that fails, a target that is missed or a feature that is not built yet.

- Throughput is missed at full size (`top_throughput_full`, 9.97 of 62.5 useful steps per cycle, measured on two builds, and `la_throughput_full`, 10.22, on the lookaside top). With 32K-state groups, 28 to 31 of the 32 MSHRs of each cluster stay busy at about 110 cycles per fill, the traffic needs about 0.02 DRAM line reads per step (about 82 bytes per cycle at the target, twice the 41 bytes per cycle budget), and finished threads then wait for their flow's other group while the payload buffer fills. More misses in flight per cluster, a shorter L2 path and a decision on the traffic's miss profile are open.
- Lane utilization is missed at full size (`top_utilization_full` 61.6%, `top_utilization_mix_full` 61.0%, measured on two builds, and 57.4% for both on the lookaside top, where the payload arrives at 39.0 bytes per cycle and fills 83% of the payload buffer on average). The payload buffer stays full (468 of 512 KiB) with the input held 36% of the time, about 780 threads are resident and the warps average about 20 lanes over eight slots, so each thread steps every 8.4 cycles instead of 6. One cluster fed directly reaches 79%.
- In `la_throughput_full` no segment record was written from about cycle 26,000 to 87,000 while scanning went on, with the payload buffer full. No rule of the specification bounds that latency, and its cause has not been analysed.
- The CI-length target tests `top_throughput`, `top_utilization` and `top_utilization_mix` fail: their 3,000-cycle window falls in the fill ramp, where 70% is out of reach, so they report figures but claim nothing.
- Coverage misses its target (`make coverage`, listed as a known failure): the cover points of a window that crosses a row and of one that crosses a page are not reached in the coverage runs, although `cluster_long_pages` and `top_dr3` pass. The lookaside top is not measured, because its runs do not fit the time in Verilator, so `txd_lookaside_top.sv`, `txd_egress_lookaside.sv` and `txd_dma_regs.sv` have no data. The weakest file measured is `txd_ctrl_regs.sv` (79.6% of lines, 57.8% of branches), and the transition pipeline's unit testbench runs out of memory when Verilator elaborates it. Seven assertions are waived in the Verilator runs, each past the first iteration of its generate loop where possible, because Verilator 5.052 shares one `$past` history across the iterations (Coverage, in the verification document). CI runs the shorter `dv/coverage/ci.list` (97.0% of lines, 94.1% of branches, 5 of 9 cover points, `make coverage-ci`).
- The MSHR and scheduler proofs take 6 to 10 minutes each, so they run in `make formal` only and CI runs only their covers. The L2 bank and match merge proofs are bounded, to 24 and 11 cycles after reset (16 and 10 in CI).
- `make synth` misses the 2,500 ps clock by 55 ps in the layout estimate of the whole inline top, after three runs. The first missed by 48 ps on the L1 clear's fan-out, which is now registered once per cluster. The second missed by 53 ps on the lane queue's fetch candidate into the operand collector; the collector now takes the candidate's pages and offset as the lane queue loads it, reads a wake's operands as the waiter enters its wake register, and the MSHR takes the L2 line into a flop without an enable, so those paths now miss by 9 to 15 ps at the collector's border. The worst paths are now one-level border paths of the hot-row table: the transition pipeline's hot address registers into `o_hot_addr` (-55 ps) and the table's served flags into the pipeline (-32 to -39 ps), then the pipeline's result port (-24 ps). Each drives all 64 banks or all 32 lanes, so they need a register per bank group or the register on the far side of the border. Paths between the units that are kept whole are not timed at full size. The lookaside top is not synthesized yet: its first run stopped because the DMA's descriptor queue (10,560 bits of flops) was over the synthesis memory limit, which is now 16,384 bits, and it was not run again.
- The operand collector's register files (32 entries of up to 128 bits) and the 64 hot-row banks (64 words each) are at or below the wrappers' 4,096-bit macro threshold, so synthesis builds them from flops: each cluster holds about 631,000 flops, and the whole block 2.81 million.
- There is no `make pnr` yet.
- `.ci/run` takes about 45 minutes on eight cores, over the half hour that CI aims at. The coverage runs in Verilator and the full-size tests are the longest parts.
- With pending lists, the ingress sustains 0.56 arrivals per cycle. The target tests need about 0.08 segments per cycle, so it does not bind there.
- The context manager's reduced one-cluster build creates 0.99 threads per cycle with work, and that build is not in the suite.
- The lookaside payload player loses one cycle per segment whose payload address is not 64-byte aligned.
