[tasks]
prove
ci
cover

[options]
prove: mode prove
prove: depth 12
ci: mode prove
ci: depth 12
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
ci: abc pdr
cover: smtbmc bitwuzla

[script]
ci: !sed 's/\(localparam int LANE_THREADS = \)4;/\12;/' txd_pkg.sv > txd_pkg_ci.sv && grep -q 'LANE_THREADS = 2;' txd_pkg_ci.sv
~ci: read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=2 --top txd_lane_queue txd_pkg.sv txd_rr_arb.sv txd_lane_queue.sv txd_lane_queue_props.sv
ci: read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=2 --top txd_lane_queue txd_pkg_ci.sv txd_rr_arb.sv txd_lane_queue.sv txd_lane_queue_props.sv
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
