[tasks]
prove
ci
cover

[options]
prove: mode bmc
prove: depth 11
ci: mode bmc
ci: depth 10
cover: mode cover
cover: depth 12
cover: vcd off

[engines]
prove: smtbmc bitwuzla
ci: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_NUM_LANES=1 -D TXD_CTX_ENTRIES=4 -D TXD_NUM_PAGES=2 -G POP_DEPTH=4 -G FOLLOW_WAIT=4 --top txd_match_merge txd_pkg.sv txd_match_pkg.sv txd_fifo.sv txd_rr_arb.sv txd_ram_1r1w.sv txd_match_pool.sv txd_match_intake.sv txd_match_follow.sv txd_match_head_sel.sv txd_match_pop_q.sv txd_match_bank.sv txd_match_merge.sv txd_match_merge_props.sv
prep -top txd_match_merge
flatten
memory_map
opt_clean
setundef -undriven -anyseq

[files]
txd_pkg.sv ../build/formal/pkg_match/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/match/txd_match_pkg.sv
../rtl/lib/txd_fifo.sv
../rtl/lib/txd_rr_arb.sv
../rtl/lib/txd_ram_1r1w.sv
../rtl/match/txd_match_pool.sv
../rtl/match/txd_match_intake.sv
../rtl/match/txd_match_follow.sv
../rtl/match/txd_match_head_sel.sv
../rtl/match/txd_match_pop_q.sv
../rtl/match/txd_match_bank.sv
../rtl/match/txd_match_merge.sv
txd_match_merge_props.sv
