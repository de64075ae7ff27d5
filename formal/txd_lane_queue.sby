[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=2 --top txd_lane_queue txd_pkg.sv txd_rr_arb.sv txd_lane_queue.sv txd_lane_queue_props.sv
prep -top txd_lane_queue
flatten
memory_map
opt_clean
setundef -undriven -anyseq

[files]
txd_pkg.sv ../build/formal/pkg/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/lib/txd_rr_arb.sv
../rtl/cluster/txd_lane_queue.sv
txd_lane_queue_props.sv
