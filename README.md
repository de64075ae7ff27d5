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

## Release

This is release 1.1.4 of Texoma-DFA (see `CHANGELOG.md`). `make pnr` now lays out the reduced builds unit by unit, and the L2 passes its layout around its eight banks, for which the bank chooses its tag write apart from its stage 0 read; the bank's behaviour at its ports is unchanged. Release 1.1.3 changed only documents. Release 1.1.2 added throughput tests on a second traffic, built each L2 bank with its own bank number in the gate-level flow, killed the last surviving mutant, let a wake be lost in the MSHR protocol models, and made every assertion run correctly in Verilator, so the coverage runs need no assertion waiver. Release 1.1.2 kept the logic of release 1.1.1 and changed only assertion code in the RTL. Release 1.1.1 mended five defects of release 1.1: a hang when a wake found no room for its match record, the length of malformed packets with a partial beat before the last, the count of table errors, the placement of single threads on half of the clusters, and the malformed interrupt of oversize packets. Release 1.1 had added even parity on every on-chip RAM that holds a copy of the rule tables. Every feature listed below is built and runs in the tests of `make test` on both tops. Results gives each measured figure with the make target that measured it, and Known issues lists what remains. Under the performance conditions of the specification the lookaside top meets the throughput target, with 64.37 useful steps per cycle on the target traffic and 72.30 on the trie-order groups with 1% of the payload planted, each measured at one seed. The inline top gives 67.83 on the trie-order groups and 62.64, 62.48 and 62.13 at three seeds of the target traffic. When each planted segment of the trie-order traffic is filled until 3.3% of its bytes are written, 1.9% of the payload lies inside planted matches, which is beyond the 1% of the conditions. On that traffic the L1 MSHRs that wait on DRAM for the deep rows of the planted rules limit the inline top to 43.81 and the lookaside top to 46.21. The lookaside top meets the lane utilization target, and every progress run stays far inside its 4,096-cycle bound. The release misses throughput on the inline top at two of three seeds, lane utilization on the inline top (69.7% against 70%), the 2,500 ps clock in the synthesis of the tops, and the layout of the transition pipeline and the cluster, so `make pnr` fails while every other unit passes it. The whole reduced block is not laid out as one design.

## Features

These are built and run in the tests listed under Results:

- Two top levels around one shared core, `txd_core`. The inline top `txd_inline_top` takes packets on AXI4-Stream and releases each one after its scan with a verdict in TUSER and a stream of match events. The lookaside top `txd_lookaside_top` fetches descriptors from a submission ring, reads the payload by DMA on its own AXI4 master with up to 256 payload beats in flight, and writes event and segment records to a completion ring with a phase bit and a coalesced interrupt.
- Ingress with 256-byte pages, a 4,096-entry pending-flow table that is the per-flow segment lock, and backpressure. Zero-length, malformed and oversize packets (and, in the lookaside variant, descriptors with a length or DMA error) are released in order with their flags. In the lookaside variant each page is freed as soon as every group's thread of its segment has moved past it, by a free cursor per segment, and the free page count reads in PAGES_FREE.
- Flow context manager with an 8,192-entry context cache whose way state sits in RAMs, DRAM write-back, version binding and rebinding after a byte limit, and thread allocation by lane credits at more than one thread per cycle, each thread on the lane of its cluster with the most free entries. A segment's threads alternate between the two halves of the clusters, and the clusters of a half take them in turn. The first COMMIT after reset clears the DRAM context array.
- Clusters with 32 thread entries per lane, whose windows, thread records and step fields sit in register-file macros, with each thread's next window prefetched into a second bank so that the thread steps on without leaving its slot, eight warp slots and a six-stage step loop through a 64-bank L1 with same-word broadcast and 32 MSHRs with lane-waiter merging. The scheduler packs warps: it issues the fullest ready slot within the oldest-first bound, folds thin slots into fuller ones, steers each lane's ready FIFO head into a join entry of the fullest open slot with that lane free, and switches a slot out at most 16 issues after it was formed. A miss that finds all 32 MSHRs busy waits out of the ready FIFO until one frees. Beside the L1, a hot-row table of 64 banks serves the steps from each group's start state and one named resting state, loaded by COMMIT.
- An eight-bank L2 whose requesters hold credits for an input queue per bank, so a busy bank holds no request to another bank. Each bank looks up its tags every cycle while its 16 MSHRs are busy, merges requests from every requester, and parks misses that find no MSHR in a replay queue of 256 entries in RAM. The tag RAM holds the valid bits, and a slot's retirement sweep walks the sets with a guaranteed share of the port. An AXI4 master with a shared pool of 128 read tags.
- A match unit that takes one accept record per cycle, merges the events of a flow's groups into nondecreasing end-offset order and emits a done token per segment, so segments are released in per-flow arrival order.
- Control with the full register map, a commit sequencer that loads the byte-class maps and hot rows into every cluster, slot retirement, interrupts, and statistics counters of traffic, errors, misses, conflicts, hot-row hits and stalls by cause (input held, output held, no ready warp, MSHRs full, L2 MSHRs full, DRAM read tags exhausted), with the lane counters also per cluster. The C register header is `sw/txd_regs.h`.
- Even parity on every on-chip RAM that holds a copy of the rule tables: one bit per 32-bit entry of the L1 data RAMs, the hot-row banks and the L2 data RAMs, one per way's tag entry of the L2 tag RAMs and one per 6-bit field of the lanes' class RAMs, each written only with its own field. An error is corrected by reading the tables again: an L1 word that fails becomes an L1 miss, an L2 line that fails clears its way and replays, and a hot row or class entry that fails is reloaded by the commit sequencer. A class entry that fails again after its reload ends its thread as a table error. Corrected and uncorrected counters per memory kind, a first-error capture register, an injection register and a parity interrupt are in the register map (see Table memory parity in the interface document).
- RAM wrappers that build every array over 4,096 bits, and the small arrays that a caller names, from the ASAP7 platform's RAM and register-file macros whose pins the router reaches, with simulation models of the macros in `rtl/lib/macros/` on one shared model, so the tests run the same tiling that synthesis gets.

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
| `CHANGELOG.md` | Changes by release |

## Building and testing

The test command is `make ci`. It makes the test cases, then runs `make lint`, `make elab`, `make formal-ci` and `make coverage-ci` side by side, then `make test` with six runs at a time, and `make mutants-ci` last, taking each mutant's baseline from the test run. The tests run apart from the other steps because a simulator run takes about 1.3 cores, and on an overloaded machine every run slows down several times. `.ci/run` installs what is missing and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds |
| `make test` | Every unit and top-level test of both variants, longest first (`ONLY="name ..."` picks some, `J=n` sets the parallel runs) |
| `make elab` | The synthesis tool's check of both builds for latches, loops and bad drivers |
| `make mutants-ci` | The planted faults of the units listed as in CI in `dv/mutants/mutants.tsv`, each against its test |
| `make coverage` | Line, branch and cover-point coverage of the RTL in Verilator over the tests of `dv/coverage/tests.list`; `make coverage-ci` is its CI form over `dv/coverage/ci.list`, which lets a listed known failure pass |
| `make formal-ci` | The SymbiYosys proofs and covers that fit the CI budget, three at a time, each within 300 s of CPU time, counted over sby and every solver process below it, and 3,600 s of wall time |
| `make synth` | Synthesis of every shipped build at full size for ASAP7 at the slow corner, outside CI; its summary goes to `syn/results_<top>.txt` |
| `make pnr` | Layout of the reduced builds unit by unit, outside CI (see Layout of the reduced build); `make pnr-UNIT` lays out one unit, and `make pnr-macro-check` each macro kind that the RAM wrappers use between flops |
| `make pnr-whole` | A trial layout of the whole reduced block as one design, outside CI |
| `make gate` | Equivalence of the reduced build's netlist with its RTL, glue included, and top-level tests on that netlist from unknown initial values, outside CI |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make formal` | Every SymbiYosys proof and cover, outside CI |
| `make mutants` | Every planted fault of the mutant table, outside CI |

`.ci/run` ran on a fresh clone with an empty HOME on eight cores in 1,385 s (23 minutes), with no other jobs on the machine. Lint, elaboration, the 14 CI proofs and `make coverage-ci` (97.5% of the lines, 94.7% of the branches and all 9 cover points of the test plan over the runs of `dv/coverage/ci.list`, 488 s) ran first, then the 245 tests in 717 s (5,610 s of CPU; 242 passed, and the 3 listed tests failed as listed), and `make mutants-ci` last (27 killed, 0 survived, 5 equivalent and 2 waived). Another run of the same tree took about three times as long, with about four times the CPU time in its tests. The simulator keeps a link file beside each cached image, rewrites it in place on every run and links more or less of a build from run to run on a busy machine, and later runs of the build inherit what the last run left, so the same test took 5.0 s of CPU in some runs and 17 to 30 s in others (the CI section of the verification document gives the runs). The test runner therefore gives each of its parallel runs a cache folder of its own, filled from the first run of its build, and the slow mark that the simulator can leave on a crowded machine is removed before each run. A `.ci/run` of the release 1.1.2 tree, on a fresh clone with an empty HOME and no other jobs on the machine, passed in 2,737 s (46 minutes) on eight cores. Lint, elaboration, the 14 CI proofs and `make coverage-ci` (96.9% of the lines, 92.4% of the branches and all 9 cover points, 750 s) came first, then 299 tests passed in 1,585 s (12,431 s of CPU, the longest `la_progress` at 289 s of CPU) and the 3 listed tests failed as listed, and `make mutants-ci` killed 34 rows, with 6 equivalent and 1 waived. An earlier run of the same tests on this release, with other jobs on the machine, took 3,616 s. So the half hour that the requirements aim at is not met, even on an idle machine. The unit tests and most top-level tests use one cluster of 32 lanes. `top_progress` and `la_progress` run on one cluster with 512 pages. The target tests, `top_progress_full`, `la_progress_full`, `top_counters_stall` and the synthesis use the full size. The simulator, synthesis, layout and equivalence tools and their versions are described in `tools/README.rst`.

### Layout of the reduced build

The reduced build of `syn/layout_sizes.f` has one cluster of 8 lanes, a 128 KiB L2 (16 KiB per bank), 256 payload pages (64 KiB), 256 contexts and a pending-flow table of 512 entries, with every other size as at full size. The reduced build also lowers the flop limit of the RAM wrappers from 4,096 to 1,024 bits (`TXD_RAM_FLOP_MAX_BITS`), so that the arrays which its smaller sizes bring under 4,096 bits are built from macros, as they are at full size: the L2 tag arrays (64 sets of 30 bits per way), the page and segment free lists, the pending-flow links and the payload buffer's link arrays, 8 bits by 256 words each. The full-size builds do not set the define, and every RAM wrapper of both full-size tops elaborates to the same size and macro tiling as before (16,108 macros for the inline top and 16,656 for the lookaside top, counted from the wrappers' own rule). Two arrays that are macros at full size stay in flops here because they fall under 1,024 bits, the context lookup sets (768 bits per bank) and the match unit's follow spill (896 bits per bank).

`make pnr` lays out the reduced build unit by unit, because the whole block, at about 1.3 million cells, is far past the 40,000 cells of one layout. It runs `make pnr-UNIT` for each unit of `PNR_UNITS`: the units of `syn/layout.f`, and the DMA engine, the lookaside egress and the early page free (`txd_page_free`), which only the lookaside top builds, from the reduced lookaside build of `syn/layout_lookaside.f`. Each unit is synthesized alone and laid out by the stock flow from one configuration (`syn/config.mk`) and the constraints of `make synth` (`syn/txd.sdc`), at 2,500 ps and at the slow and fast corners, with timing repair in every stage, hold repaired with a margin of 10 ps and the RAM macros placed by the flow. Every unit takes the port delays of `syn/txd.sdc`, so each input and output has 500 ps of the period outside the unit for setup and 50 ps for hold. The routed netlist is then proved equal to the unit's RTL by the equivalence checker, and `syn/layout_report.py` prints the area, utilization, setup and hold slack at both corners, total negative slack, DRC count, and the run time and peak memory of each stage. A unit passes when every net is routed, the router reports no DRC violation, the setup and hold slack are not negative at either corner and the equivalence check exits 0. A missing report, a flow error or an undecided check fails it. The leaf units and blocks run first, two at a time (`PNR_J`), then the units split into blocks, and `make pnr` ends by naming the units that did not pass and fails if there is one. An equivalence check may take up to 8 GB, so two units at a time may need 16 GB, and `PNR_J=1` runs one at a time. The unit figures of Results were measured by each unit's own target, most on two cores beside other layouts, so their run times are longer than on an idle machine. `make pnr` as a whole was not run from a clean checkout on this release.

The match unit repairs setup with a margin of 50 ps (`LAYOUT_SETUP_MARGIN_txd_match`). Without it the routed unit missed by 13.7 ps at the slow corner, on the path from the L2 response (`i_l2_resp`) to the walk's address register (`u_walk.addr_r`), which carries some 20 hold buffers that the input's short hold side needs. The margin raises the repair target only, and the clock and port delays are unchanged.

A unit too large for one layout is split along its own hierarchy. Its blocks are laid out first as units, `make pnr-abstract-UNIT` writes the abstract of each (a LEF view and a timing model per corner), and the parent is synthesized with its blocks as black boxes and places them as macros (`PNR_BLOCKS_UNIT`). A block routes on M1 to M6 and takes its pins on M4 to M6, so that the parent's power grid (`syn/layout_pdn.tcl`) can cross it with M7 straps and reach the block's own M6 straps. The parent's equivalence check leaves its blocks as black boxes, and each block is proved in its own run. The cluster places its eight operand collectors and its transition pipeline this way, and the L2 its eight banks.

The L2 (`syn/layout_l2_banks.tcl`) stands its banks in two rows of four on a die of 806 by 560 um, with a channel of about 160 um between the rows for its request queues, crossbar and response queues, spread at a placement density of 0.35. Each bank takes its memory read port, statistics and parity reports on the edge that faces the die edge and every other pin on the edge that faces the channel (`syn/layout_bank_pins.tcl`), and the L2 puts each bank's request credits on the die edge beside that bank (`syn/layout_l2_pins.tcl`). The clock tree balances the banks' clock pins against the L2's own registers within 100 ps. Each read response input still reaches its bank's registers some 400 ps after the L2's own, so hold repair is run again after the clock tree with up to 70% of the cells as buffers (`syn/layout_l2_hold.tcl`), and each bank repairs setup with a margin of 1,100 ps, because in the L2 its ports lose that much of the period to the late clock pin, the wires across the die and the hold buffers. The margins raise the repair targets only; the clock and port delays are unchanged. The operand collector takes every pin on the side that faces the pipeline in the cluster. The other blocks are placed unflipped in rows by `syn/layout_blocks.tcl`.

The transition pipeline, at 355,000 cells, was laid out whole, and not split around its L1 banks. As a block of the cluster it does not route (see Known issues), so neither it nor the cluster passes `make pnr`.

`make pnr-synth-txd_inline_top` synthesizes the whole reduced top in parts, for `make gate` and `make pnr-whole`, because its flat synthesis passed 8 GB: each unit alone, the cluster around its operand collector and transition pipeline, the L2 around its banks, and the top's glue around the units. The parts are joined into one netlist.

| Part | Cells before | Cells after | Flops before | Flops after | Macros before | Macros after |
|---|---|---|---|---|---|---|
| `txd_l2` | 553,850 | 336,105 | 153,071 | 91,695 | 80 | 144 |
| `txd_ingress` | 46,406 | 21,221 | 10,922 | 4,841 | 56 | 80 |
| `txd_payload_buf` | 57,352 | 46,787 | 11,878 | 9,859 | 336 | 360 |
| `txd_xpipe` | 354,567 | 354,567 | 82,126 | 82,126 | 768 | 768 |
| `txd_match` | 124,600 | 124,600 | 26,464 | 26,464 | 412 | 412 |
| `txd_cluster` | 94,510 | 94,510 | 13,473 | 13,473 | 144 | 144 |
| `txd_opcoll`, 8 copies | 8 x 12,375 | 8 x 12,375 | 8 x 3,192 | 8 x 3,192 | 8 x 25 | 8 x 25 |
| `txd_fcm` | 76,856 | 76,856 | 19,270 | 19,270 | 48 | 48 |
| `txd_ctrl` | 67,895 | 67,895 | 16,947 | 16,947 | 0 | 0 |
| `txd_axi_master` | 28,768 | 28,768 | 8,891 | 8,891 | 0 | 0 |
| `txd_egress_inline` | 22,520 | 22,520 | 6,848 | 6,848 | 4 | 4 |
| Glue of the top | 161 | 161 | 2 | 2 | 0 | 0 |
| Joined netlist | 1,526,485 | 1,272,990 | 375,428 | 305,952 | 2,048 | 2,160 |

These are the figures of `make pnr-synth-txd_inline_top` with the earlier and the present `syn/layout_sizes.f`, with the L2 as one part. `make pnr-whole` lays out that joined netlist as one design, a trial outside `make pnr`, with settings that lighten the flow to fit the memory of one shared machine (`LAYOUT_LIGHT` in `syn/config.mk`: the floorplan removes the synthesis buffers instead of repairing timing, no timing report is written between stages, global placement works on wire length and density alone, and the clock tree and global route stages leave out timing repair) and with the remedies that its global route named (`LAYOUT_ROUTABLE`: routability-driven global placement, 30% core utilization, a placement density of 0.45, macro halos of 6 um, and timing repair back in the clock tree and global route stages). It needs over 10 GB. Its one run got through placement (1,748,425 instances, placement overflow 0.100, 32% utilization, 45 minutes of finished steps) and was ended by the machine at 13.7 GB during timing repair after the clock tree, when the worst setup slack had come from -2,911 ps to -857 ps in six passes. An earlier run with the lightened settings alone, on 5 cores beside other jobs, ended at global routing after 44 minutes of flow:

| Step | Run time | Peak memory | Figures |
|---|---|---|---|
| Netlist import | 0.2 min | 1.9 GB | 1,272,990 cells |
| Floorplan | 2.1 min | 4.4 GB | 1,238,859 instances once 34,113 unused cells were removed, 9,348 synthesis buffers removed and 67,390 tie cells added, 40% utilization of a 1,044 um square die |
| Macro placement | 6.3 min | 4.2 GB | 2,160 macros, 54 row pieces between macros possibly out of reach of the power straps |
| Tap cells and power grid | 1.5 min | 3.0 GB | 98,535 tap and end cells |
| Placement without pins, then pins | 3.2 min | 2.2 GB | 2,736 pins |
| Global placement | 11.6 min | 6.4 GB | overflow 0.099, 17.6 m of wire, routing estimate 1.32 times the target in the worst 1% of the die |
| Resizer | 2.7 min | 7.6 GB | 1,557,541 instances after 147,064 buffers were inserted for 45,699 slew and 11,683 capacitance violations, 4 drivers left over their slew limit |
| Detailed placement | 2.5 min | 5.9 GB | 42% utilization, no placement violation |
| Clock tree | 3.8 min | 6.7 GB | 300,877 sinks, 13,980 clock buffers, latency 965 to 1,047 ps, skew 82 ps |
| Global routing | 10.2 min | 10.0 GB | 31.1 m of wire over 1,539,328 nets and 34% of the tracks in use, but 7.9% of the die over capacity, up to 6.8 times near the transition pipeline's L1 data macros and hot-row banks at the lower right, so the step ends with congestion |

Memory is given as the peak of each step in GB of 2^30 bytes. The whole block is not laid out to the end (see Known issues). `make gate` proves each synthesized part, the glue included, equal to its RTL and runs three top-level tests on the joined netlist from unknown initial values.

## Results

Each figure was measured by the make target named beside it. The target traffic is the one the performance conditions of the specification state: two groups per flow from content rules of 8 to 64 bytes (32,634 and 33,393 states), 2,048 active flows, segments of 64 to 1,500 bytes and 1% of the bytes inside planted matches. The planted matches are whole rules drawn from all 1,920 rules of the two groups, with fresh bytes for each class or wildcard of a rule every time it is planted. A second throughput traffic (`*_throughput_trie`) has groups of 857 and 873 rules of 8 to 64 bytes drawn evenly over 42 characters (33,874 and 33,866 states in 43 byte classes), numbered in the order that walking the rules first reaches them, with the plants in a random 30% of the segments. Its `_dense` tests fill each planted segment until 3.3% of its bytes are written, which plants 1.9% of the payload, beyond the 1% of the performance conditions (see Known issues). The verification document describes both traffics. The throughput figures were measured on the present tree. The inline top's full-size lane utilization and progress figures were also measured on the present tree. The lookaside top's full-size utilization and progress figures were also measured on the present tree, except the utilization with 8 groups mixed, which was measured on the build with the window prefetch, before the registers at the pipeline border, the table memory parity and the mends of release 1.1.1 were merged into it.

| Figure | Result | Target | Build | Measured by |
|---|---|---|---|---|
| Throughput, 32K-state groups, 200-cycle DRAM | 62.64 useful steps per cycle (100.2 Gb/s), 1,829 distinct rules planted; 62.48 and 62.13 on two more seeds (see Known issues) | 62.5 steps per cycle | full size | `make test ONLY="top_throughput_full top_throughput_full_seed51 top_throughput_full_seed52" TEST_TIMEOUT=5400` |
| Throughput on the lookaside top, 200-cycle host memory | 64.37 useful steps per cycle (103.0 Gb/s), 1,885 distinct rules planted, 930 s of CPU | 62.5 steps per cycle | full size | `make test ONLY=la_throughput_full TEST_TIMEOUT=5400` |
| Throughput, trie-order groups, 1% of the payload planted in 30% of the segments | 67.83 useful steps per cycle on the inline top and 72.30 on the lookaside top | 62.5 steps per cycle | full size | `make test ONLY="top_throughput_trie la_throughput_trie" TEST_TIMEOUT=5400` |
| Throughput, trie-order groups, each planted segment filled until 3.3% of its bytes are written (1.92% and 1.91% of the payload planted, beyond the performance conditions) | 43.81 useful steps per cycle on the inline top and 46.21 on the lookaside top, and 50.72 and 55.29 in a window of 16,000 cycles after 8,000 (see Known issues) | none (the tests compare with 62.5 steps per cycle) | full size | `make test ONLY="top_throughput_trie_dense la_throughput_trie_dense top_throughput_trie_dense_short la_throughput_trie_dense_short" TEST_TIMEOUT=5400` |
| Lane utilization, regex tables that fit in L1 | 69.7% of issue slots useful (89.15 steps per cycle) | 70% | full size | `make test ONLY=top_utilization_full TEST_TIMEOUT=5400` |
| The same with 8 groups mixed | 69.8% (89.34 steps per cycle) | 70% | full size | `make test ONLY=top_utilization_mix_full TEST_TIMEOUT=5400` |
| Lane utilization on the lookaside top | 73.6% of issue slots useful (94.18 steps per cycle), and 73.6% with 8 groups mixed (94.24 steps per cycle, payload in at 50.05 bytes per cycle) | 70% | full size | `make test ONLY="la_utilization_full la_utilization_mix_full" TEST_TIMEOUT=5400` |
| Longest wait of a ready thread from ready to its first issue, lanes near full, random backpressure, misses to DRAM | 82 cycles (mean 5.7) over a 100,000-cycle window with 32.0 threads resident per lane, and 82 cycles (mean 5.4) on the lookaside top with a slow host and a full completion ring | 4,096 cycles | full size | `make test ONLY="top_progress_full la_progress_full" TEST_TIMEOUT=5400` |
| The same on one cluster, 32 threads resident per lane | 137 cycles (mean 22.7), and 126 cycles (mean 27.6) on the lookaside top with a slow host and a full completion ring | 4,096 cycles | 1 cluster, 512 pages | `make test ONLY="top_progress la_progress"` |
| Issue of a popped thread, oldest-first bound of 8 cycles | 11 cycles at most after its pop into a slot or join entry | bound plus 30 cycles | 1 cluster | `make test ONLY=top_starve_oldest` |
| Warp slot loop, S0 to next S0 without a switch-out | 6 cycles at least | 6 cycles | 1 cluster | `make test ONLY=cluster_same_line` |
| A bank held busy by slow DRAM reads, one cluster | 221 misses to the other banks answered while it is held, the slowest in 109 cycles | 200 cycles | 1 cluster | `make test ONLY=cluster_busy_bank` |
| L2 hits to a bank whose 16 MSHRs wait on DRAM | answered within 15 cycles, and requests to other banks within 96 | 100 and 300 cycles | unit | `make test ONLY=l2_busy_hits` |
| Thread creation per cycle with work, context manager | 1.25 threads per cycle with work on one cluster, 1.27 on four (5,380 threads in 4,315 cycles with work, and 5,658 in 4,462) | 1 | unit | `make test ONLY="fcm_ctx_rate fcm_ctx_rate_four"` |
| Match unit intake per offered cycle | 1.000 records taken per cycle with a record offered, also with every flow in one bank | 1 | unit | `make test ONLY="match_intake_rate match_one_bank"` |
| Lookaside payload into the ingress, 200-cycle host memory | 56.7 bytes per cycle, at most 256 beats in flight | 31.25 | unit | `make test ONLY=dma_rate` |
| Line, branch and cover-point coverage of `rtl/` in Verilator, both tops and the unit testbenches | 98.2% of the lines (2,886 of 2,940), 95.5% of the branches (1,648 of 1,726) and all 9 cover points of the test plan, over the 72 runs of `dv/coverage/tests.list` in one call, all passed, with no assertion waived; 1,962 s for the runs on 5 cores of the release 1.1.2 tree, beside `make formal` | 90%, 90% and every cover point | 1 cluster and unit | `make coverage COVERAGE_J=5` |
| Synthesis of the whole inline top, slow corner | worst setup slack -34 ps by the layout estimate, on the tree before the border registers moved (see Known issues); 3.12 mm2 (2.21 mm2 of it in 15,852 macros), 6.48 M cells, 1.25 M flops (232,369 per cluster), 22 minutes of CPU, 15.3 GB | 2,500 ps clock | full size | `make synth-txd_inline_top` (`syn/results_txd_inline_top.txt` holds the release run) |
| Synthesis of the whole lookaside top, slow corner | worst setup slack -26 ps by the layout estimate (see Known issues); 3.15 mm2 (2.24 mm2 of it in 16,208 macros), 6.54 M cells, 1.24 M flops, 48 minutes of CPU, 15.1 GB | 2,500 ps clock | full size | `make synth` (`syn/results_txd_lookaside_top.txt`) |
| Synthesis of the reduced build in parts, for layout | 1,272,990 cells, 305,952 flops, 2,160 macros, 0.41 mm2; 510 s of CPU in 12 runs, 1.42 GB at most, with the L2 as one part, on the tree laid out below; on the release 1.1.2 RTL, with the L2 around its banks and each bank built for its own bank number, 1,399,781 cells, 316,305 flops and 2,304 macros in 20 runs, 340 s of CPU, 2.7 GB at most | none | reduced | `make pnr-synth-txd_inline_top` |
| Layout of the whole reduced block as one design | placed with its clock tree, 1,557,541 instances, 42% utilization; global routing ends with congestion (see Known issues) | 2,500 ps at both corners | reduced | `make pnr-whole` (a trial outside `make pnr`) |
| Gate-level tests on the joined netlist of the reduced block, from unknown initial values | `gate_smoke`, `gate_table_err` and `gate_version` pass on the netlist of the release 1.1.2 RTL, every control output known from the first edge after reset; 37, 265 and 574 s, two at a time | pass | reduced | `make gate-sim` |
| Equivalence of the reduced block's netlist with its RTL | on the release 1.1.2 RTL, the glue and 18 of the 19 parts proved (`txd_l2`, the eight banks `txd_l2_bank_0` to `txd_l2_bank_7`, `txd_cluster`, `txd_fcm`, `txd_ingress`, `txd_ctrl`, `txd_opcoll`, `txd_match`, `txd_payload_buf`, `txd_axi_master`, `txd_egress_inline`); `txd_xpipe` undecided (see Known issues) | every part proved | reduced | `make gate-equiv` |
| Layout of the reduced build, `txd_xpipe` alone, as a block of the cluster (routed up to M6) | not passed: global routing ends with congestion (see Known issues). Routed up to M7 on the tree before the table memory parity, it passed with 459,446 cells, 768 macros, 44.0% utilization, setup slack +89.0 and +947.8 ps, hold +52.0 and +18.8 ps | 2,500 ps at both corners | reduced | `make pnr-txd_xpipe` |
| Layout of the reduced build, `txd_match` alone | 190,582 cells, 412 macros, 43.0% utilization; setup slack +287.8 ps (slow) and +1,018.1 ps (fast), hold +53.0 and +11.0 ps, no DRC violation, every net routed, routed netlist proved equivalent (201 s); flow 15.0 minutes, 3.4 GB | 2,500 ps at both corners | reduced | `make pnr-txd_match` |
| Layout of the reduced build, `txd_ctrl` alone | 109,952 cells, 50.0% utilization; setup slack +474.9 ps (slow) and +1,138.9 ps (fast), hold +53.5 and +18.1 ps, no DRC violation, every net routed, routed netlist proved equivalent (90 s); flow 5.0 minutes, 1.6 GB | 2,500 ps at both corners | reduced | `make pnr-txd_ctrl` |
| Layout of the reduced build, `txd_fcm` alone | 105,846 cells, 48 macros, 45.9% utilization; setup slack +236.0 ps (slow) and +1,192.8 ps (fast), hold +65.8 and +17.3 ps, no DRC violation, every net routed, routed netlist proved equivalent (85 s); flow 6.0 minutes, 1.7 GB | 2,500 ps at both corners | reduced | `make pnr-txd_fcm` |
| Layout of the reduced build, `txd_payload_buf` alone | 69,491 cells, 360 macros, 42.5% utilization; setup slack +523.2 ps (slow) and +1,036.3 ps (fast), hold +57.8 and +11.4 ps, no DRC violation, every net routed, routed netlist proved equivalent (24 s); flow 4.9 minutes, 2.0 GB | 2,500 ps at both corners | reduced | `make pnr-txd_payload_buf` |
| Layout of the reduced build, `txd_ingress` alone | 46,355 cells, 80 macros, 45.4% utilization; setup slack +179.3 ps (slow) and +996.0 ps (fast), hold +52.9 and +12.3 ps, no DRC violation, every net routed, routed netlist proved equivalent (24 s); flow 3.4 minutes, 1.0 GB | 2,500 ps at both corners | reduced | `make pnr-txd_ingress` |
| Layout of the reduced build, `txd_axi_master` alone | 42,674 cells, 51.2% utilization; setup slack +476.4 ps (slow) and +1,250.7 ps (fast), hold +50.0 and +22.7 ps, no DRC violation, every net routed, routed netlist proved equivalent (13 s); flow 2.2 minutes, 0.7 GB | 2,500 ps at both corners | reduced | `make pnr-txd_axi_master` |
| Layout of the reduced build, `txd_egress_inline` alone | 28,959 cells, 4 macros, 45.1% utilization; setup slack +1,220.8 ps (slow) and +1,426.4 ps (fast), hold +44.4 and +9.4 ps, no DRC violation, every net routed, routed netlist proved equivalent (10 s); flow 1.8 minutes, 0.6 GB | 2,500 ps at both corners | reduced | `make pnr-txd_egress_inline` |
| Layout of the reduced build, `txd_opcoll` alone, as a block of the cluster (routed up to M6, every pin on one side) | 23,751 cells, 28 macros, 45.0% utilization; setup slack +683.8 ps (slow) and +1,243.4 ps (fast), hold +38.7 and +17.6 ps, no DRC violation, every net routed, routed netlist proved equivalent (8 s); flow 2.4 minutes, 0.5 GB | 2,500 ps at both corners | reduced | `make pnr-txd_opcoll` |
| Layout of the reduced build, each L2 bank `txd_l2_bank_0` to `txd_l2_bank_7` alone, as a block of the L2 (port width of 2 bits, routed up to M6) | 39,882 to 41,394 cells, 33 macros, 43.8% to 44.0% utilization; setup slack +1,009.3 to +1,060.0 ps (slow) and +1,276.7 to +1,310.5 ps (fast), hold +37.6 to +56.8 ps and +12.7 to +20.2 ps, no DRC violation, every net routed, each routed netlist proved equivalent to the bank of its own number (9 to 27 s); flow 3.7 to 7.5 minutes, 0.9 GB | 2,500 ps at both corners | reduced | `make pnr-txd_l2_bank_0` to `make pnr-txd_l2_bank_7` |
| Layout of the reduced build, `txd_l2` around its eight banks | 253,213 cells and 8 banks, 61.4% utilization of an 806 by 560 um die; setup slack +107.9 ps (slow) and +753.0 ps (fast), hold +73.7 and +30.7 ps, no DRC violation, every net routed, routed netlist proved equivalent with the banks as black boxes (32 s); flow 13.3 minutes, 4.2 GB | 2,500 ps at both corners | reduced | `make pnr-txd_l2` |
| Layout of the reduced build, `txd_cluster` around its operand collectors and transition pipeline | not run, because its pipeline block does not route (see Known issues) | 2,500 ps at both corners | reduced | `make pnr-txd_cluster` |
| Layout of the reduced lookaside build, `txd_dma` alone | 93,662 cells, 100 macros, 44.3% utilization; setup slack +93.3 ps (slow) and +869.9 ps (fast), hold +57.5 and +12.1 ps, no DRC violation, every net routed, routed netlist proved equivalent (46 s); flow 5.6 minutes, 1.7 GB | 2,500 ps at both corners | reduced | `make pnr-txd_dma` |
| Layout of the reduced lookaside build, `txd_egress_lookaside` alone | 13,334 cells, 16 macros, 46.3% utilization; setup slack +650.9 ps (slow) and +1,162.1 ps (fast), hold +74.8 and +34.0 ps, no DRC violation, every net routed, routed netlist proved equivalent (7 s); flow 1.0 minutes, 0.4 GB | 2,500 ps at both corners | reduced | `make pnr-txd_egress_lookaside` |
| Layout of the reduced lookaside build, `txd_page_free` alone | 6,106 cells, 28 macros, 42.7% utilization; setup slack +358.8 ps (slow) and +1,332.0 ps (fast), hold +76.6 and +21.6 ps, no DRC violation, every net routed, routed netlist proved equivalent (3 s); flow 0.6 minutes, 0.4 GB | 2,500 ps at both corners | reduced | `make pnr-txd_page_free` |

The accounting of `top_throughput_full` (`dv/top/txd_acct.svh`) splits the 128 issue slots of each cycle: 47.2% stepped, 1.8% missed in the L1, 11.6% lost a bank, 8.7% empty beside a ready thread, 23.5% empty because the lane's thread is in another warp, 6.1% parked on a miss, 1.2% otherwise. Of the 62.64 useful steps per cycle, 2.24 are completed at wakes. There are 6.47 threads resident per lane (lane means from 5.89 to 7.05, standard deviation 0.47). Per useful step, 0.661 steps are served by the hot-row table, 0.303 hit in the L1 and 0.036 miss. The L2 takes 1.97 lookups per cycle, of which 82.3% hit, 0.3% merge into a pending read and 17.5% miss, and the DRAM reads 0.0055 lines per useful step. An L1 miss that hits in the L2 wakes its thread after 26.6 cycles: 1.0 waiting for the L2 request, 20.6 in the L2 and 5.0 from the fill to the wake. One answered by DRAM takes 231.3 cycles (1.0, 225.3 and 5.0). The L1 MSHRs are 29.4 of 32 open on average, 1.06 of them not yet sent, and no MSHR is free in 42.7% of the cycles. The payload buffer holds 87.7% of its pages in scan and 11.4% pending behind a segment of the same flow, and is full on average. The longest wait of a ready thread was 72 cycles. With the earlier planting of 256 fixed strings the same test gave 64.44, with 93.8% of the L2 lookups hitting and 0.0019 DRAM lines read per useful step, so the drop goes with the L2 misses of the deep rows of the many more rules that are now planted.

In the run of `top_utilization_full` on the build with the window prefetch, which gave 69.8%, the slots split into 69.8% stepped, 3.4% lost a bank, 3.9% empty beside a ready thread, 16.0% empty because the lane's thread is in another warp, 5.0% waiting for a window, 1.6% finished and not yet freed, and 0.3% with no warp issued. A thread steps every 8.8 cycles with 6.40 threads resident per lane (5.66 to 7.29, standard deviation 0.68), 94.5% of the steps are served by the hot-row table, and the input is held 27.3% of the cycles because the payload buffer is full. Of the window ends in the measuring window, 139,062 stepped on in the slot into a prefetched window, 17,491 found the next window landed after the step's issue and went back to the ready FIFO, and 396,003 waited for their window, 35.2 cycles on average. A thread's first window took 80.3 cycles on average. The window ports took 5.64 windows per cycle. Each of the eight ports had a request offered in every cycle and the payload buffer took one in 70.5% of them, and a window landed 4.4 cycles after its port took it, so the waits are spent before a port takes the request, while the other lanes of the port are served. At one window per 16 steps, 5.64 windows per cycle carry 90.2 steps per cycle, so the window fetch bandwidth of the payload buffer, and not the prefetch or the scheduler, now bounds the figure. In `top_utilization_mix_full` 69.6% of the slots stepped and 0.3% missed in the L1, 16.1% are empty because the lane's thread is in another warp, 4.9% lost a bank, 4.2% are empty beside a ready thread and 3.0% wait for a window, with 6.38 threads resident per lane (5.78 to 6.99), 5.65 windows fetched per cycle and the input held 27.5% of the cycles. Before the window prefetch, the same tests gave 69.3% and 69.0%, and 5.6% of the slots of `top_utilization_full` waited for a window. The accounting counts a slot as waiting for a window only when every resident thread of its lane has stepped to the end of its window and waits, so a prefetch in flight for a thread that still steps is not counted.

In `la_utilization_full` (`make test ONLY=la_utilization_full TEST_TIMEOUT=5400`) the payload buffer holds 76.6% of its pages in scan, 22.7% pending behind a segment of the same flow, 0.5% waiting for a thread and 0.1% being written, with 2.0 of its 2,048 pages free on average. That is 511.5 KiB of payload on average and 512 KiB at most. No page waits for its release once scanned, because the lookaside top frees each page as soon as every group's thread has moved past it. The window ports of this run, on the present tree, had a request offered in every port cycle and took one in 74.3% of them, so 27,798 window ends stepped on in the slot, 4,010 found the next window landed after their issue and 551,631 waited, 62.9 cycles on average. In `top_throughput_full`, where the ports took a request in 50.8% of their cycles, all 398,366 window ends stepped on in the slot. The page monitor counts each page from its pop off the free list, and in every cycle of the run it found the states adding up to the pages taken, none of them negative, and the pages taken and the ingress free count making up the buffer. The test's own figure of payload held in the block, 671.2 KiB on average, counts a segment's payload from its DMA read to the write of its segment record, and so includes payload whose pages have already been freed.

The progress tests time every thread from the cycle it enters its lane's ready FIFO to the cycle it first issues. In the 100,000-cycle window of `top_progress_full` the waits fall into the bins of 0-7, 8-15, 16-31, 32-63 and 64-127 cycles 1,242,436, 344,636, 9,497, 1,680 and 22 times, and in that of `la_progress_full` 1,134,718, 158,913, 4,840, 602 and 53 times, with none longer. Both were run on the present tree. `la_pages_unscanned` and `la_pages_thread_err` show the free page count back at 2,048 after segments that no thread walks and after read and table errors on one group, with no double free. `top_regs_access` checks 1,183 register accesses against the register map. `top_counters_stall` passes at full size: CNT[25] (a bank's replay queue holds a request and no MSHR is free) read 74,201 and CNT[26] (DRAM read tags exhausted) 5,537, each between the bounds that its monitors give.

`make model` passes its four models on the present tree, as the Texoma-DFA protocol models document describes, in 3 minutes 34 seconds. The protocol models of the MSHRs include a wake that is lost for want of room for its match record, after which the thread issues its step again, which can hit, join an MSHR, or miss and read the line again. The L1 cycle model takes 158 to 172 seconds on a lightly loaded machine, so on a heavily loaded one it can pass its 300-second limit. `make formal-ci` runs 14 proof and cover tasks, among them the L2 bank with its replay queue (bounded, 24 cycles), the 2-lane MSHR proof (k-induction, depth 8) and the 6-slot warp scheduler proof with steering (k-induction, depth 10). The lane queue proof follows each entry's next-window state with the prefetch, and its 2-entry task passed in 4 s of CPU and its cover task in 19 s (`make formal-run-txd_lane_queue.ci formal-run-txd_lane_queue.cover`), and its 4-entry task in 459 s (`make formal-run-txd_lane_queue.prove`). `make formal-ci` passed its 14 tasks in the CI run of release 1.1.2. `make formal` passed all 15 of its proof and cover tasks on the release 1.1.2 tree, among them the 8-slot scheduler proof (k-induction, depth 12, 79 s of CPU), the L2 bank to 28 cycles (127 s), the lane queue prove task (264 s) and the MSHR wide task (86 s), on a machine shared with a coverage run. Each proof, its depth and its time are listed in the Proofs and models section of the verification document. Of the 41 deliberate test bugs of the mutant table, 34 are killed by their tests, 6 are proved equivalent with eqy (M10, M16, M23, M30, M32, M46), and 1 is waived with its reason (M05). M33, which ends a slot's retirement before its L2 sweep, is killed by `top_retire`, which times each retirement against the sweep and retires a slot twice. M49, which changes how an L1 parity error that finds every MSHR busy is handled, is killed by `cluster_l1_parity_busy`, which reads injected words while every MSHR is busy (see the Mutants section of the verification document). M38 and M42 send a thread that lost its bank or returned from a miss to the head of its lane's ready FIFO, and the ready-order check of `top_ready_order` fails on both. A FIFO with one source at its head starves no thread at the loads of the progress tests (the longest wait in `top_progress` grows from 132 to 209 cycles under M42), so the wait monitor alone does not catch them. M43 gives the oldest-first fallback the wrong slot and is killed by `top_starve_oldest`. M44 raises the 16-issue switch-out cap to 31, the most that the slot's issue count holds, and is killed by the slot model of `cluster_steer`. M45 removes the cap and is killed by the ready-wait check of `top_starve_long` (see Known issues).

## Known issues

Each line is a test that fails, a target that is missed or a feature that is not built yet.

- The inline top misses the throughput target of 62.5 useful steps per cycle at two of three seeds of the target traffic. `top_throughput_full` gives 62.64, `top_throughput_full_seed51` 62.48 and `top_throughput_full_seed52` 62.13. Of the slots of the inline run at seed 50, 23.5% are empty because the lane's thread is in another warp and 11.6% lose a bank, and 17.5% of the L2 lookups miss. In a diagnostic run outside the make targets, with a monitor on the transition pipeline, the L1 steps that lost on `top_throughput_full_seed52` were 46% misses held for want of a free MSHR, 37% misses that lost the cluster's one MSHR allocation of the cycle or found both ways of their set pending, and 17% bank conflicts. The two extra seeds are listed in `dv/known_failing.list`.
- The four dense trie-order tests fail because they compare their figures with 62.5 useful steps per cycle, but their traffic lies beyond the performance conditions of the specification, so the throughput target does not apply to them. Each planted segment is filled until 3.3% of its bytes are written, and the last string planted into a segment overshoots that share. The traffic therefore puts 1.92% of the payload inside planted matches on the inline top and 1.91% on the lookaside top, where the conditions give 1%. `top_throughput_trie_dense` gives 43.81 and `la_throughput_trie_dense` 46.21, and in a window of 16,000 cycles after 8,000 `top_throughput_trie_dense_short` and `la_throughput_trie_dense_short` give 50.72 and 55.29, falling from 56.55 to 44.86 and from 60.99 to 47.96 over the four parts of the window. Each useful step then takes 0.010 L1 MSHRs that are answered from DRAM, against 0.005 with 1% planted, and each of them is held for 230 cycles, while the 0.024 MSHRs per step that the L2 answers are held for 14. The 32 MSHRs of a cluster are open 30.1 on average and none is free in 56% of the cycles, so at the MSHR demand and hold times of the 100,000-cycle window the 128 MSHRs of the block allow at most about 48.5 useful steps per cycle. At 62.5 useful steps per cycle and 200 cycles of DRAM latency they allow at most about 0.0074 MSHRs answered from DRAM per useful step. In a diagnostic run of the same kind, outside the make targets and with a monitor on the transition pipeline, the L1 steps that lost on `top_throughput_trie_dense_short` were 55% misses held for want of a free MSHR, 31% misses that lost the cluster's one MSHR allocation of the cycle or found both ways of their set pending, and 14% bank conflicts. The four tests are listed in `dv/known_failing.list`.
- The L1 set of a line is bit 2 to bit 0 of its line address. A row of 33 to 64 entries spans four lines, so those bits are one bit of the state and the class part, and the lines of classes 0 to 15, where most random bytes fall, use two of the eight sets of each bank. In a trial outside the make targets with the set taken from bits 8 to 6 instead, `top_throughput_trie_dense_short` gave 55.50 useful steps per cycle in place of 50.72, with 16% fewer L1 misses, and `top_throughput_full_seed52` gave 62.11 in place of 62.13. The set function of the L1 is not changed.
- Lane utilization is missed on the inline top: `top_utilization_full` gives 69.7% of the issue slots useful against 70%, and `top_utilization_mix_full` gives 69.8%, on the present tree. On the build with the window prefetch they gave 69.8% and 69.9%, and the prefetch had raised them from 69.3% and 69.0%. Both runs fetch 5.6 windows per cycle, one per 16 steps, and most window ends still wait for their window before a port takes its request, so the figure is bound by how many window requests the payload buffer takes from the eight window ports (70.5% of the port cycles, with a request offered in every one), and not by the warp scheduler. With 6.4 threads resident per lane and the payload buffer full, 16% of the slots are empty because the lane's thread is in another warp. A trial outside the make targets in which a window that a stream blocks no longer blocks the windows ranked below it gave 69.7% again, with the window ports taking a request in 70.3% of their cycles, so the conflicts between windows are not what binds. More window ports, or more window bandwidth per port, is the next step, and it lies in the payload buffer and the window fetch ports.
- A warp slot without the 16-issue switch-out cap (M45) is caught by a progress test only on a narrow range of loads. `top_starve_long` runs 1,024 flows with segments of 3,072 to 6,144 bytes, which keeps about six threads resident per lane. In `make mutants ROWS=M45` it failed without the cap, with ready waits of up to 22,153 cycles and stayed waits of up to 10,204 cycles against the bound of 4,096. With the cap, `make test ONLY=top_starve_long` gave at most 54 and 94 cycles. Runs by hand at the seeds 59, 60 and 61 failed without the cap as well (longest waits of 15,043 to 26,924 cycles) and passed with it (at most 88 cycles), but at seed 59 the first wait passed the bound only 49,000 cycles into the 60,000-cycle window. With segments of 1,024 to 6,144, 2,048 to 3,072, 2,560 to 5,120 or 4,096 to 8,192 bytes, at the seeds 58 and 59, no wait passed 2,200 cycles without the cap. `top_starve_scarce` no longer catches the fault, with a longest stayed wait of 4,017 cycles in the last run of `.ci/run`.
- The CI-length target tests `top_throughput`, `top_utilization` and `top_utilization_mix` fail: their 3,000-cycle window falls in the fill ramp, so they report figures but claim nothing (24.93 useful steps per cycle, 48.4% and 45.1% of the issue slots useful in the last run of `make ci`).
- Neither top has been shown to meet the 2,500 ps clock in the layout estimate of `make synth`. The last synthesis of the inline top that finished, `make synth-txd_inline_top SYNTH_THREADS=4`, ran on the tree before the hot-row descriptor and served-flag registers moved into the transition pipeline. It missed by 34.1 ps on the hot-row arbiter's served flags into the pipeline (`lane_served_r` to `i_hot_served`), by 27.3 ps on the hot-row descriptors (`hot_desc_r` to `i_hot_desc`) and by 15.9 ps on the MSHR request register out of it (`req_r` to `o_l2_req`), and every wake path met. The lookaside top was last synthesized from the release RTL, before the wake register moved (-26 ps). Seven runs of `make synth` on the present tree ended when the machine ran out of memory, the last two of them `make synth-txd_inline_top SYNTH_THREADS=4` on the release 1.1.2 tree, were ended in the blast of the netlist, 9 minutes into the run, after it had passed 10.5 GB while other jobs held a few GB, so neither top has figures for it. Synthesis builds the pipeline apart and gives the side outside each border bit about what it first estimated for it, so a flop that drives a pipeline input straight misses when the final estimate finds it later. The descriptor copy and the S3 served flags therefore now sit inside the pipeline (see the step loop in the specification). `make synth-unit-txd_cluster SYNTH_THREADS=2` on the present tree, with the window prefetch merged, gives 254,438 flops and +49 ps inside the units, and the estimate of the border bits misses by 30.5 ps on the window responses into the collectors (`i_win_resp` to `i_win_entry`), by 7.1 ps on the class into the pipeline (`o_issue_cls` to `i_issue_cls`), by 3.4 and 2.6 ps on the prefetch's issue flags out of the collector (`issue_window_last_r` to `o_issue_window_end`, `issue_more_r` to `o_issue_more`) and by 2.3 ps on the hot-row valid flags (`hot_r` to `o_hot_valid`). The served-flag and descriptor paths meet there. Only this run of the cluster alone builds the collector apart, and its window responses arrive at 20% of the period by the constraints. Both tops build the collector in place and time those paths whole. With the table memory parity merged, the same target gives 259,647 flops, 1,824 macros and -1 ps inside the units (263 s of CPU, 2.7 GB), and the estimate of the border bits misses by 14.3 ps on the L1 parity report out of the pipeline (`o_par_l1_report`, formed from the S4 parity flags and registered outside the pipeline, in the cluster) and by 7.0 ps on the prefetch's window-end flag out of the collector (`issue_window_last_r` to `o_issue_window_end`). Registering the report inside the pipeline, with the cluster passing it on, would keep its cycle and remove that border path; it is not built. Neither top was synthesized with the parity, because `make synth` needs 15 GB and could not run beside the test runs. The per-unit border report of the results files times every border bit over the whole netlist before buffering, with ideal clocks, and overstates misses on nets of large fan-out. In the last inline run its worst bits were the write-back's ready into the pipeline (`i_wake_ready`, -591.9 ps to the MSHR state), the finish port between the context manager and the ingress (`i_finish`, -487.8 ps), the pick entry into the collectors (`i_pick_entry`, -465.2 ps), the wake operands out of them (`o_wake_state_bits`, -383.6 ps), the hot-row banks out of the pipeline (`o_hot_bank`, -98.2 ps) and the L2 responses into the match unit (`o_resp` to `i_l2_resp`, -74.3 and -65.8 ps). The layout estimate buffers these nets and found no miss on them beyond the three paths named above, so it is the figure to meet.
- `make pnr` fails, because the transition pipeline and the cluster do not pass. Every other unit of both reduced builds, the eight L2 banks and the L2 around them pass (see Results). As a block of the cluster, routed up to M6, the transition pipeline (420,626 cells and 85,181 flops from synthesis, 768 macros) does not route: `make pnr-txd_xpipe` on the present tree ended global routing with 12,289 tracks over capacity after its repair passes, with 44% of the tracks in use at 43% utilization. A run with its pins held to the sides that face its partners in the cluster ended the same way. A trial at 30% core utilization (`CORE_UTILIZATION=30` on the command line, not kept) left 681 tracks over capacity after the first global route, but the timing repair after it raised that to 61,036, and the step failed. Routed up to M7, on the tree before the table memory parity, it had passed. The cluster needs its pipeline's abstract, so it was not laid out; its parent has never been laid out to the end. The pipeline needs more routing room on M1 to M6 (a lower utilization, or a split around its L1 banks) before the cluster can be tried. The pipeline's equivalence check also gets no answer (next line).
- `make gate-equiv` does not pass, and `make pnr-txd_xpipe` could not pass if the pipeline routed, because the equivalence check of `txd_xpipe` gets no answer. On the release 1.1.2 RTL it stopped after 1,783 s (3,097 s of CPU, 6.62 GB) with one point undecided, bit 39 of `o_par_l1_report` (the top bit of the count of failing L1 parity reads, a population count over the 64 banks), and no difference found. An earlier run on four threads got no answer after 3,583 s. Every other part and the glue are proved, each L2 bank against the reference of its own bank number. On the present RTL the check of the pipeline's synthesized netlist for layout (`make pnr-synth-txd_xpipe`, then the check that `make pnr-equiv-txd_xpipe` runs) again ended at its 1,800 s budget after 1,786 s (4,702 s of CPU, 6.5 GB) with the same bit undecided, and 42,367 of 42,368 points decided. A 64-bank count of the same form, outside the design, was proved in 48 s, so the cause lies in the pipeline's netlist around the count and is not known. Two trials outside the make targets did not help: summing the count over groups of eight banks left the same bit undecided, and registering the report inside the pipeline, with the cluster passing it on, left 1,342 points undecided. Neither was kept.
- The L2 replay queue of a bank is looked up at most once every three cycles, because one replay at a time is in the bank's pipeline. A requester whose response ready stays low stops a bank once two responses for it wait, and the two response queues of each bank and requester hold their lines in flops. The match unit and the commit sequencer send their L2 requests through one adapter each, in order, so a request to a bank without credit holds their later requests.
- The whole reduced block is not laid out as one design, nor assembled from its units' layouts. `make pnr-whole` (a trial outside `make pnr`) lays out the joined netlist of about 1.27 million cells flat. With the lightened settings alone, the block (1,272,990 cells, 2,160 macros) was floorplanned, placed and given its clock tree in 7.6 GB at most, but global routing ended with congestion after 10 minutes and 10.0 GB: 7.9% of the die asked for more tracks than detailed routing can fill, up to 6.8 times the capacity near the transition pipeline's L1 data macros and the hot-row banks. With the routing remedies, the run was ended for lack of memory during timing repair after the clock tree. A timing run by hand on the clock-tree stage's database of the lightened run (placement wire estimates, outside the make targets) gave a setup slack of -1,796.7 ps and a hold slack of -914.5 ps at the slow corner. The top's own logic between the units (161 cells and 2 flops, in `txd_core`) is therefore laid out only in these trials.
- On a loaded machine the simulator can restart a long run after an internal fault, which makes that run several times slower.
- With pending lists, the ingress sustains 0.56 arrivals per cycle. The target tests need about 0.08 segments per cycle, so it does not bind there.
- The context manager's reduced one-cluster build creates 0.99 threads per cycle with work, and that build is not in the suite.
- The lookaside payload player loses one cycle per segment whose payload address is not 64-byte aligned.
- The lookaside tests print the payload held in the block from each segment's DMA read to its segment record, so the figure passes the buffer's 512 KiB (670 KiB in `la_utilization_full`) although the buffer holds at most 512 KiB.
