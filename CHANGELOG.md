# Change log

## 1.1.4 (2027-01-03)

- `make pnr` lays out the reduced builds unit by unit: every unit of both reduced builds, the blocks of a split unit before it, two at a time, and it names the units that fail. It no longer lays out the whole block as one design, which `make pnr-whole` still tries outside it.
- The L2 is laid out around its eight banks: the banks stand in two rows around a channel for the L2's queues and crossbar, with their pins on the edges that face the channel and the die edge, the clock tree balances the banks' clock pins with the L2's own registers, hold is repaired again with a higher buffer cap, and each bank repairs setup with a margin. Each bank and the L2 pass their layout checks and equivalence checks.
- The L2 bank chooses its tag write apart from its stage 0 read, so that the read address and enables pass one multiplexer after the write decision. Its behaviour at its ports is unchanged, and the mutant table's lines for M50 and M52 follow the move.
- The operand collector takes every pin on the side that faces the transition pipeline.
- The transition pipeline does not route as a block of the cluster, and its equivalence check gets no answer, so it and the cluster fail `make pnr` (listed in the README).

## 1.1.3 (2026-12-24)

- The README documents the lookaside top as meeting the throughput target under the performance conditions of the specification, and the inline top as missing it at two of three seeds of the target traffic.
- The dense trie-order tests fill each planted segment until 3.3% of its bytes are written, which puts 1.9% of the payload inside planted matches where the conditions give 1%. The README, the verification document and the reasons of the known-failing list give their figures for traffic beyond the conditions, where the throughput target does not apply.
- The RTL, the tests and the flows are unchanged.

## 1.1.2 (2026-12-24)

- Every assertion that needs a past value inside a generate loop keeps its own history registers, so all of them run correctly in Verilator and the coverage flow has no assertion waiver left. The control unit tests are in the coverage lists.
- The protocol models of the MSHRs let a wake be lost for want of room for its match record, after which the thread issues its step again.
- `cluster_l1_parity_busy` reads words stored with wrong parity while every MSHR of the cluster is busy, and the cluster testbench checks every failed L1 read against a model of the stored parity and the conversion rules, so mutant M49 is killed and the parity rows run in `make mutants-ci`.
- The synthesis of the reduced build for layout builds each L2 bank with its own bank number, so the joined gate-level netlist is equal to the RTL in every bank and `make gate-equiv` proves the L2 and each bank.
- Throughput tests on a second traffic: groups of rules of even length over 42 characters with their states numbered in trie order, all 64 service classes, and plants in a random 30% of the segments, either at 1% of the payload or filling each planted segment until 3.3% of its bytes are written. The tests print the figures of each part of their window, and the lookaside host can keep a fixed number of descriptors posted and read the completion ring at a fixed period.

## 1.1.1 (2026-12-23)

- A wake whose step needs a match record and finds no room for it is taken as a loser and its thread issues the step again, so a wake no longer holds the MSHR fills while the records that would free the room wait for the parked threads. This removes a hang with flows of several groups over tables larger than the L1.
- A malformed packet with a partial beat before the last is stored, counted and released as its kept bytes, packed into full beats and one partial last beat, and advances the flow offset by its kept length.
- CNT[12] and the other per-lane statistics count a step and a wake that end in one lane and cycle as two.
- Single threads alternate between the two halves of the clusters, so all four clusters take them.
- An oversize packet no longer raises INT_STATUS.malformed.
- The throughput tests plant whole rules drawn from every rule of the service class, with fresh bytes for each plant, and `top_retire` checks that a slot reads FREE only after its L2 sweep and retires twice.
- The interface document and `sw/txd_regs.h` state the reserved rule ID, the address bits that the block keeps, reads of write-only registers, writes to unmapped addresses, the slot and epoch of unscanned segments, profiles that name a group twice and the BYTE_LIMIT boundary.

## 1.1 (2026-12-22)

- Even parity on every on-chip RAM that holds a copy of the rule tables: the L1 data RAMs, the hot-row table, the class RAMs and the L2 tag and data RAMs. An error is corrected by reading the tables again, through an L1 miss, an L2 replay or a reload of the hot row or class entry by the commit sequencer. A class entry that fails again after its reload is handled as a table error.
- New registers: PAR_CAPTURE and PAR_INJECT at 0x0050 and 0x0054, the parity counters PCNT at 0x0300, STATUS.reload_busy (bit 11) and the parity interrupt (INT_STATUS and INT_ENABLE bit 12). The C header `sw/txd_regs.h` has the new names.
- A RETIRING slot now also waits for its parity reloads before it becomes FREE.
- The control unit testbench `tb_ctrl`, and parity tests in the cluster, L2 and top-level benches.
- A window prefetch in the operand collector: each thread's next window is fetched into a second bank, so a thread steps into it without leaving its slot.
- The hot-row descriptors and the served flags are registered inside the transition pipeline, to shorten the wires across its border.
- The test runner gives each parallel run its own simulator cache folder, and the mutant table has 30 drawn rows and six more drawn over the parity logic.
- Layouts of the reduced build's units alone, among them the lookaside units, and the whole block again with the router's remedies for congestion.

## 1.0 (2026-12-22)

First release of the scan engine.

- The inline top `txd_inline_top` and the lookaside top `txd_lookaside_top` around the shared core `txd_core`, with the ingress and payload buffer, the flow context manager, four clusters of 32 lanes with their L1 and MSHRs, the eight-bank L2, the AXI4 DRAM master, the match unit, the control block and the two resident rule-set versions.
- The register map of the interface document and the C register header `sw/txd_regs.h`.
- Unit and top-level testbenches with their reference model, the mutant table, the formal proofs and the protocol models.
- Timing constraints, synthesis and layout configuration for ASAP7.

The figures of this release and the targets it misses are given in the README under Results and Known issues.
