[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=2 --top txd_warp_sched txd_pkg.sv txd_cluster_pkg.sv txd_rr_arb.sv txd_warp_sched.sv txd_warp_sched_props.sv
prep -top txd_warp_sched
flatten
memory_map
opt_clean
setundef -undriven -anyseq

[files]
txd_pkg.sv ../build/formal/pkg/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/pkg/txd_cluster_pkg.sv
../rtl/lib/txd_rr_arb.sv
../rtl/cluster/txd_warp_sched.sv
txd_warp_sched_props.sv
