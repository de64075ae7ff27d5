[tasks]
prove

[options]
prove: mode prove
prove: depth 4

[engines]
prove: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=2 --top txd_xpipe_addr txd_pkg.sv txd_cluster_pkg.sv txd_xpipe_addr.sv txd_xpipe_addr_props.sv
prep -top txd_xpipe_addr
flatten
memory_map
opt_clean

[files]
../rtl/pkg/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/pkg/txd_cluster_pkg.sv
../rtl/cluster/txd_xpipe_addr.sv
txd_xpipe_addr_props.sv
