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

- Two top levels around one shared core, `txd_core`. The inline top `txd_inline_top` takes packets on AXI4-Stream and releases each one after its scan with a verdict in TUSER and a stream of match events. The lookaside top `txd_lookaside_top` fetches descriptors from a submission ring, reads the payload by DMA on its own AXI4 master with up to 256 payload beats in flight, and writes event and segment records to a completion ring with a phase bit and a coalesced interrupt.
- Ingress with 256-byte pages, a 4,096-entry pending-flow table that is the per-flow segment lock, and backpressure. Zero-length, malformed and oversize packets (and, in the lookaside variant, descriptors with a length or DMA error) are released in order with their flags. In the lookaside variant each page is freed as soon as every group's thread of its segment has moved past it, by a free cursor per segment, and the free page count reads in PAGES_FREE.
- Flow context manager with an 8,192-entry context cache whose way state sits in RAMs, DRAM write-back, version binding and rebinding after a byte limit, and thread allocation by lane credits at more than one thread per cycle. The first COMMIT after reset clears the DRAM context array.
- Clusters with 32 thread entries per lane, whose windows, thread records and step fields sit in register-file macros, eight warp slots and a six-stage step loop through a 64-bank L1 with same-word broadcast and 32 MSHRs with lane-waiter merging. The scheduler packs warps: it issues the fullest ready slot within the oldest-first bound, folds thin slots into fuller ones, refills a slot's free lanes from the ready queues after each write-back, and switches a slot out at most 16 issues after it was formed. Beside the L1, a hot-row table of 64 banks serves the steps from each group's start state and one named resting state, loaded by COMMIT.
- An eight-bank L2 with MSHRs that merge requests from every requester and a registered response port per requester, and an AXI4 master with a shared pool of 128 read tags.
- A match unit that takes one accept record per cycle, merges the events of a flow's groups into nondecreasing end-offset order and emits a done token per segment, so segments are released in per-flow arrival order.
- Control with the full register map, a commit sequencer that loads the byte-class maps and hot rows into every cluster, slot retirement, interrupts, and statistics counters of traffic, errors, misses, conflicts, hot-row hits and stalls by cause (input held, output held, no ready warp, MSHRs full, L2 MSHRs full, DRAM read tags exhausted), with the lane counters also per cluster. The C register header is `sw/txd_regs.h`.
- RAM wrappers that build every array over 4,096 bits, and the small arrays that a caller names, from the ASAP7 platform's RAM and register-file macros, with simulation models of the macros in `rtl/lib/macros/` on one shared model, so the tests run the same tiling that synthesis gets.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit; `rtl/txd_core.f` lists the shared core, `rtl/txd_inline.f` and `rtl/txd_lookaside.f` the two shipped builds |
| `dv/` | Unit and top-level testbenches, reference model, table builder and test cases, mutant table, gate-level file lists |
| `formal/` | SymbiYosys proofs and their property modules |
| `model/` | Murphi protocol models |
| `doc/` | Specification, interface, verification plan, protocol models, design review |
| `syn/` | Timing constraints, the synthesis results of `make synth`, and the layout configuration, sizes and report script of `make pnr` |
| `sw/` | Register header |
| `tools/` | Commands of the simulator, synthesis, layout and equivalence tools, and their versions (`tools/README.rst`) |

## Building and testing

The test command is `make ci`. It makes the test cases, then runs `make lint`, `make elab`, `make formal-ci`, `make test` and `make coverage-ci` side by side, and `make mutants-ci` after the tests, taking each mutant's baseline from the test run. `.ci/run` installs what is missing and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make test` | Every unit and top-level test of both variants, longest first (`ONLY="name ..."` picks some, `J=n` sets the parallel runs) |
| `make elab` | The synthesis tool's check of both builds for latches, loops and bad drivers |
| `make mutants-ci` | The planted faults of the units listed as in CI in `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator over the tests of `dv/coverage/tests.list`; `make coverage-ci` is its CI form over `dv/coverage/ci.list`, which lets a listed known failure pass |
| `make formal-ci` | The SymbiYosys proofs and covers that fit the CI budget, three at a time, each within 180 s of CPU time and 900 s of wall time |
| `make synth` | Synthesis of every shipped build at full size for ASAP7 at the slow corner, outside CI; its summary goes to `syn/results_<top>.txt` |
| `make pnr` | Layout of the reduced build unit by unit, outside CI (see Layout of the reduced build) |
| `make gate` | Equivalence of the reduced build's unit netlists with their RTL, and top-level tests on its netlist from unknown initial values, outside CI |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make formal` | Every SymbiYosys proof and cover, outside CI |
| `make mutants` | Every planted fault of the mutant table, outside CI |

In its last run on eight cores `.ci/run` took 29 minutes (1,751 s), beside a full-size synthesis on the same machine: the 228 tests took 18 minutes (5,937 s of CPU) beside lint, elaboration, the 14 CI proofs and the coverage runs, and the mutants followed the tests. The unit tests and most top-level tests use one cluster of 32 lanes. `top_progress` and `la_progress` run on one cluster with 512 pages. The target tests, `top_progress_full`, `la_progress_full`, `top_counters_stall` and the synthesis use the full size. The simulator, synthesis, layout and equivalence tools and their versions are described in `tools/README.rst`.

### Layout of the reduced build

`make pnr` lays out the reduced build of `syn/layout_sizes.f`: one cluster of 8 lanes, a 128 KiB L2 (16 KiB per bank), 256 payload pages (64 KiB) and 256 contexts, with every other size as at full size. The whole reduced block is past what the flow lays out on one machine, so each unit of `PNR_UNITS` in the Makefile is synthesized alone and laid out through the stock flow from one configuration (`syn/config.mk`) and the constraints of `make synth` (`syn/txd.sdc`), at 2,500 ps and at the slow and fast corners. `syn/layout_report.py` prints each unit's area, utilization, setup and hold slack at both corners, total negative slack, DRC count and run time, and fails on a missing report.

## Results

Each figure was measured by the make target named beside it. The target traffic is the one the performance conditions of the specification state: two groups per flow from content rules of 8 to 64 bytes (32,634 and 33,393 states), 2,048 active flows, segments of 64 to 1,500 bytes and 1% of the bytes inside planted matches.

| Figure | Result | Target | Build | Measured by |
|---|---|---|---|---|
| Throughput, 32K-state groups, 200-cycle DRAM | 53.04 useful steps per cycle (84.9 Gb/s) with refills; 55.70 (89.1 Gb/s) with warp packing before refills | 62.5 steps per cycle | full size | `make test ONLY=top_throughput_full TEST_TIMEOUT=3600` |
| Throughput on the lookaside top, 200-cycle host memory | 50.42 useful steps per cycle (80.7 Gb/s), before warp packing | 62.5 steps per cycle | full size | `make test ONLY=la_throughput_full TEST_TIMEOUT=3600` |
| Lane utilization, regex tables that fit in L1 | 67.7% of issue slots useful (86.6 steps per cycle) | 70% | full size | `make test ONLY=top_utilization_full TEST_TIMEOUT=3600` |
| The same with 8 groups mixed | 61.2%, before warp packing | 70% | full size | `make test ONLY=top_utilization_mix_full TEST_TIMEOUT=3600` |
| Lane utilization on the lookaside top | 72.9%, and 72.4% with 8 groups mixed (payload in at 49.5 bytes per cycle), before warp packing | 70% | full size | `make test ONLY="la_utilization_full la_utilization_mix_full" TEST_TIMEOUT=3600` |
| Lane utilization, the same tables fed to one cluster | 79.2% useful | 70% | 1 cluster | `make test ONLY=cluster_hot_util` |
| Longest wait of a ready thread from ready to its first issue, 32 threads resident per lane, random backpressure | 193 cycles (mean 18.7), and 218 cycles (mean 12.9) on the lookaside top with a slow host and a full completion ring | 4,096 cycles | 1 cluster, 512 pages | `make test ONLY="top_progress la_progress"` |
| Warp slot loop, S0 to next S0 without a switch-out | 6 cycles at least | 6 cycles | 1 cluster | `make test ONLY=cluster_same_line` |
| Thread creation per cycle with work, context manager | 1.25 (two clusters), 1.22 (four) | 1 | unit | `make test ONLY="fcm_ctx_rate fcm_ctx_rate_four"` |
| Match unit intake per offered cycle | 1.000, and 1.005 with every flow in one bank | 1 | unit | `make test ONLY="match_intake_rate match_one_bank"` |
| Lookaside payload into the ingress, 200-cycle host memory | 56.7 bytes per cycle | 31.25 | unit | `make test ONLY=dma_rate` |
| Synthesis of the whole inline top, slow corner | worst setup slack -66 ps by the layout estimate; 2.56 mm2 (1.71 mm2 of it in 8,052 macros), 6.08 M cells, 1.19 M flops (225,086 per cluster), 28 minutes of CPU, 11 GB; measured before the write-back result register, the refills and the DMA change | 2,500 ps clock | full size | `make synth` (`syn/results_txd_inline_top.txt`) |
| Synthesis of the whole lookaside top, slow corner | worst setup slack -69 ps by the layout estimate; 2.59 mm2 (1.73 mm2 of it in 8,127 macros), 6.14 M cells, 1.20 M flops, 25 minutes of CPU, 12 GB; measured before the write-back result register, the refills and the DMA change | 2,500 ps clock | full size | `make synth` (`syn/results_txd_lookaside_top.txt`) |
| Synthesis of one cluster alone, flat, slow corner | worst setup slack +40 ps by the layout estimate; 0.31 mm2 (0.15 mm2 of it in 1,392 macros), 1.16 M cells, 218,945 flops, before the result register moved into the write-back | 2,500 ps clock | one cluster, full size | `make synth-unit-txd_cluster` |
| Synthesis of the L2 alone, slow corner | worst setup slack +113 ps by the layout estimate; 447,061 cells, 99,066 flops, 384 macros | 2,500 ps clock | full size | `make synth-unit-txd_l2` |
| Layout of the reduced build, `txd_axi_master` | 43,304 cells, 51.5% utilization; setup slack +524.6 ps (slow) and +1,202.6 ps (fast), hold +53.7 and +25.4 ps, no DRC violation, every net routed, routed netlist proved equivalent | 2,500 ps at both corners | reduced | `make pnr-txd_axi_master` |
| Layout of the reduced build, `txd_ctrl` | 95,943 cells, 49.5% utilization; setup slack +613.6 and +1,279.9 ps, hold +51.1 and +24.5 ps, no DRC violation, every net routed, routed netlist proved equivalent | 2,500 ps at both corners | reduced | `make pnr-txd_ctrl` |

The accounting of `top_throughput_full` (`dv/top/txd_acct.svh`) splits the 128 issue slots of each cycle: 39.9% stepped, 1.6% missed in the L1, 11.9% lost a bank, 12.2% empty beside a ready thread, 29.3% empty because the lane's thread is in another warp, 3.8% parked on a miss, 0.7% without an issue. A thread steps every 14.1 cycles with 6.4 threads resident per lane, the L1 MSHRs are 30.3 of 32 busy, and an L1 miss that hits in the L2 waits 31.7 cycles for its L2 request. Before refills the same run had 34.1% of the slots empty beside a ready thread and 9.2% in another warp, and its misses waited 8.7 cycles for the L2 request. The payload buffer holds 85.6% of its pages in scan and 11.7% pending behind a segment of the same flow.

The progress tests time every thread from the cycle it enters its lane's ready FIFO to the cycle it first issues, with every lane holding 32 threads. `top_starve_reset` runs one cluster with the switch threshold at one lane, and its longest wait was 562 cycles with warp packing. `la_pages_unscanned` and `la_pages_thread_err` show the free page count back at 2,048 after segments that no thread walks and after read and table errors on one group, with no double free. `top_regs_access` checks 1,183 register accesses against the register map.

`make model` passes its four models, as the Texoma-DFA protocol models document describes; they were not rerun this round. `make formal-ci` runs 14 proof and cover tasks, now with the 2-lane MSHR proof (k-induction, depth 8) and the 6-slot warp scheduler proof (k-induction, depth 12) that covers packing, folds and refills, and all 14 passed in the last CI run. The 8-slot scheduler proof (k-induction, depth 14, 454 s) and the 4-lane MSHR proof (74 s) run in `make formal` and passed in runs of their own; the whole of `make formal` was not rerun. Each proof, its depth and its time are listed in the Proofs and models section of the verification document. Of the 30 rows of the mutant table, 23 are killed by their tests, 5 are proved equivalent with eqy (M10, M16, M23, M30, M32) and 2 are waived with their reasons (M05, M33). M16 and M23 were proved again after the context manager's start path and the pending-flow table were split. In the last CI run M25 (the inline egress's descriptor response ready) survived `top_backpressure`, which no longer provokes it with the present scheduling. It is killed by `top_dr2` (slow match walk, then a short segment), which its row now names.

## Known issues

Each line is a test that fails, a target that is missed or a feature that is not built yet.

- Throughput is missed at full size: `top_throughput_full` gives 53.04 useful steps per cycle with refills and gave 55.70 with warp packing alone, against 62.5. With refills the warps are fuller, so more lanes lose a bank (11.9% of the slots) and the L1 MSHRs stay 30 of 32 busy, and 29% of the slots are empty because a lane's few threads (6.4 resident) sit in other warps. The payload buffer is full, so reaching the target needs a thread to step about every 12 cycles instead of 14, or more threads resident. The lookaside figure (`la_throughput_full`, 50.42) was measured before warp packing and refills and has not been rerun.
- Lane utilization is missed on the inline top: `top_utilization_full` gives 67.7% with warp packing and refills, where about 6.4 threads are resident per lane, a thread steps every 9.2 cycles and 16% of the issue slots are empty because the lane's thread is in another warp. A refill fills every free lane of the slot just written back, even when a fuller slot has the same lane free, and steering each ready thread to the fullest slot is not built. The inline payload buffer stays full, with the input held about 36% of the time. `top_utilization_mix_full` (61.2%) was measured before warp packing and has not been rerun.
- The lookaside utilization figures (72.9%, 72.4%) were measured before warp packing and refills were merged, and have not been rerun on the merged build.
- The CI-length target tests `top_throughput`, `top_utilization` and `top_utilization_mix` fail: their 3,000-cycle window falls in the fill ramp, so they report figures but claim nothing.
- `top_starve` fails: it is built to show that the progress monitors flag a wait over 4,096 cycles when the oldest-first bound is at its largest value, but with warp packing and refills the longest wait at that bound is 321 cycles (568 before refills), because every slot switches out within 16 issues. So the monitors' ability to fail is not yet shown by a test.
- The full-size progress runs `top_progress_full` and `la_progress_full` (`dv/*/full.list`) have not been run to their end. `la_progress_full` reached the end of its window with 32 threads per lane and a longest wait of 231 cycles before warp packing, and was stopped in its drain.
- Coverage is listed as a known failure (`make coverage`): the whole of `dv/coverage/tests.list`, now with eleven lookaside runs, the register access test and the payload buffer, ingress and transition pipeline testbenches, has not been measured in one run, and `dv/coverage/ci.list` has no lookaside run and misses the cover points that only the long top-level runs reach. The window cover points are bound to the payload buffer's window ports, the only place where a window crosses a row or a page, because a cluster always fetches a thread's windows in 16-byte steps from the first byte of a page. `make coverage-ci` over `dv/coverage/ci.list` gives 97.8% of lines, 95.4% of branches and 8 of 9 cover points (the context evicted while its flow is pending is not reached), and five files of the lookaside path and the page reports have no data in it (`txd_egress_lookaside.sv`, `txd_dma_regs.sv`, `txd_page_free.sv`, `txd_page_walk.sv`, `txd_page_report.sv`). Seven assertions are waived in the Verilator runs because Verilator 5.052 shares one `$past` history across generate iterations (Coverage, in the verification document).
- Both tops miss the 2,500 ps clock in the layout estimate of `make synth`, the lookaside top by 69 ps, on the registered L2 response into the transition pipeline (`i_l2_resp`, -68 ps, one level) and the operand collector's issue state vector (-57 ps). The whole inline top misses the 2,500 ps clock by 66 ps in the layout estimate, after four runs: the worst paths are now the operand collector's issue state vector into the transition pipeline (`issue_svec_r` to `i_issue`, -65 ps, one level), the pipeline's result port (-20 ps, since moved into the write-back and not yet synthesized again) and the MSHR wake valid (-17 ps). Both runs were made before the write-back result register, the refills and the DMA change. The border report of each results file lists the few border bits that reach no clocked end as not timed. The per-unit border report of the synthesis script times every border bit of the kept units over the whole netlist before buffering, so it overstates misses on nets with a large fan-out (down to -603 ps on the inline top's ingress border), and the layout estimate is the figure to meet.
- `top_counters_stall` fails its aim on CNT[26]: since warp packing, refills and the registered L2 responses were merged, its traffic no longer exhausts the DRAM read tags, because the L2 reads peak at 111 of the 120 tags they may use while one L2 bank's 16 MSHRs fill first (also with 1,500-cycle DRAM reads). The traffic must spread its deep walks over the L2 banks. The other counters of the test are checked and agree.
- The operand collector's wake flags and fetch offset still drive the write-back and window fetch from flops on the collector's side of the border (-15, -10 and -9 ps in the earlier synthesis of the whole inline top).
- `make pnr` passes on two of its ten units (`txd_axi_master`, `txd_ctrl`). `txd_egress_inline` ends with 414 router DRC violations, all at the pins of its two `fakeregfile_128x64` macros, whose pins the router cannot reach legally, so every unit with those macros (ingress, payload buffer, context manager, match unit, transition pipeline, operand collector) is expected to fail the same way until the wrapper maps those shapes to other macros. The transition pipeline, L2, payload buffer, match unit, operand collector and context manager have not been laid out.
- `make gate` has checked the synthesized netlists of `txd_axi_master`, `txd_ctrl` and `txd_egress_inline` against their RTL (all equivalent). The other units' netlists of the reduced build, the gate-level tests from unknown values and the equivalence of the top's glue have not been run, because the unit syntheses of the reduced build did not finish. The same three tests pass on the reduced build's RTL (`make test ONLY="gate_rtl_smoke gate_rtl_table_err gate_rtl_version"`).
- With pending lists, the ingress sustains 0.56 arrivals per cycle. The target tests need about 0.08 segments per cycle, so it does not bind there.
- The context manager's reduced one-cluster build creates 0.99 threads per cycle with work, and that build is not in the suite.
- The lookaside payload player loses one cycle per segment whose payload address is not 64-byte aligned.
- The L2 keeps its tag valid bits in flops (about 131,000 over the eight banks), read through 2,048-to-1 multiplexers.
