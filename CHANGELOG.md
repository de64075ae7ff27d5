# Change log

## 1.0 (2026-12-22)

First release of the scan engine.

- The inline top `txd_inline_top` and the lookaside top `txd_lookaside_top` around the shared core `txd_core`, with the ingress and payload buffer, the flow context manager, four clusters of 32 lanes with their L1 and MSHRs, the eight-bank L2, the AXI4 DRAM master, the match unit, the control block and the two resident rule-set versions.
- The register map of the interface document and the C register header `sw/txd_regs.h`.
- Unit and top-level testbenches with their reference model, the mutant table, the formal proofs and the protocol models.
- Timing constraints, synthesis and layout configuration for ASAP7.

The figures of this release and the targets it misses are given in the README under Results and Known issues.
