[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=4 --top txd_hot_arb txd_pkg.sv txd_rr_arb.sv txd_hot_arb.sv txd_hot_arb_props.sv
prep -top txd_hot_arb
flatten
memory_map
opt_clean

[files]
../rtl/pkg/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/lib/txd_rr_arb.sv
../rtl/cluster/txd_hot_arb.sv
txd_hot_arb_props.sv
