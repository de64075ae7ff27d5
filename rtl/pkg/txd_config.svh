// Texoma-DFA build sizes

// Full-size defaults. A build overrides them with +define+NAME=VALUE, for
// example the one-cluster test build and the reduced layout build.
`ifndef TXD_NUM_CLUSTERS
`define TXD_NUM_CLUSTERS 4
`endif

`ifndef TXD_NUM_LANES
`define TXD_NUM_LANES 32
`endif

`ifndef TXD_L2_BANK_KIB
`define TXD_L2_BANK_KIB 128
`endif

`ifndef TXD_CTX_ENTRIES
`define TXD_CTX_ENTRIES 8192
`endif

`ifndef TXD_NUM_PAGES
`define TXD_NUM_PAGES 2048
`endif
