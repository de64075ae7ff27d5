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
- Control with the full register map, a commit sequencer that loads the byte-class maps and hot rows into every cluster, slot retirement, interrupts and statistics counters. The C register header is `sw/txd_regs.h`.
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

The test command is `make ci`, which runs `make lint`, `make test` and `make elab`. `.ci/run` installs what is missing and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make test` | Every unit and top-level test (`ONLY="name ..."` picks some, `J=n` sets the parallel runs) |
| `make elab` | The synthesis tool's check for latches, loops and bad drivers |
| `make model` | The Murphi models (needs the `rumur` package), outside CI |
| `make formal` | The SymbiYosys proofs, outside CI |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their tests, outside CI |

The simulator, synthesis tool and their versions are described in `tools/README.rst`.

## Results

Each figure was measured by the make target named beside it, with one cluster of 32 lanes.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Lane utilization, L1-resident tables | 72.4% useful, 89.5% of issue slots used | 70% useful | `make test ONLY=cluster_utilization` |
| Longest wait of a ready thread for issue | 53 cycles | 4,096 cycles | `make test ONLY=cluster_utilization` |
| Warp slot loop, S0 to next S0 without a switch-out | 6 cycles at least | 6 cycles | `make test ONLY=cluster_same_line` |
| Match unit intake | 0.98 records per offered cycle | 1 per cycle | `make test ONLY=match_intake_rate` |
| Throughput on the top level | not measured yet | 62.5 useful steps per cycle | |

`make model` passes its three models, as described in `doc/protocol_models.rst`. `make formal` passes every proof and every cover but one, as described in `doc/verification.rst`. Of the 28 rows of the mutant table, 21 are killed by their tests, 2 are proved equivalent with eqy, 2 are waived with their reasons and 3 survive (see below).

## Known issues

Each line is a test that fails, a target that is missed or a feature that is not built yet.

- The lookaside variant is specified in `doc/interface.rst` but not built.
- The throughput target and the top-level lane utilization are not measured yet, and the four-cluster build is linted and elaborated but not simulated.
- With L1-resident tables and mostly non-matching traffic, start-state rows concentrate on few L1 banks and can cap lane utilization below the target. The proposed per-lane copy of the start-state rows is not built.
- `top_pinned_set` fails: a segment refused because every way of its context set is held by write errors sends its start record with the context index of way 0, which resets that flow's merge state, so the held flow's next segment is not released until another one arrives.
- The flow context manager creates 0.88 to 0.91 threads per cycle (`fcm_ctx_rate`), below one request per cycle through the context pipeline.
- With pending lists, the ingress sustains 0.56 arrivals per cycle, and the match unit takes 0.89 records per cycle when every flow falls in one of its two banks.
- Mutants M16 (context manager), M23 (ingress) and M24 (payload buffer) survive their tests and have no equivalence proof yet, so the rows of those units are not in CI. The row of the AXI master (M30) is proved equivalent but its proof takes about 15 minutes, so it is not in CI either. Two rows that did not build were removed and are not yet replaced by a new draw.
- Line and branch coverage are not measured, and the formal proofs are not part of CI.
- In `make formal`, the scheduler's cover of a slot that waits exactly seven cycles is no longer reached within its depth of 20 (nor 31) since a slot may issue again right after its write-back. The bound itself is still proved; whether the bound can be tightened is not yet checked.
- There is no `make synth` or `make pnr` yet, the RAM wrappers are not mapped to the PDK's macros, and no timing of the block is reported.
