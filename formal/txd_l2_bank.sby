[tasks]
prove
ci
cover

[options]
prove: mode bmc
prove: depth 28
ci: mode bmc
ci: depth 24
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
prove: smtbmc bitwuzla
ci: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -D TXD_NUM_CLUSTERS=1 -D TXD_L2_BANK_KIB=1 -G PORT_W=2 -G WAITERS=4 -G RESP_DEPTH=2 --top txd_l2_bank txd_pkg.sv txd_fifo.sv txd_macro_model.sv fakeram7_2048x39.sv fakeram7_256x256.sv fakeram7_256x32.sv fakeram7_64x25.sv fakeram7_64x256.sv fakeram_32x46.sv fakeram_512x8.sv fakeregfile_128x64.sv fakeregfile_32x46.sv fakeregfile_64x64.sv txd_ram_1rw.sv txd_ram_1r1w.sv txd_l2_mshr.sv txd_l2_replay.sv txd_l2_bank.sv txd_l2_bank_props.sv
prep -top txd_l2_bank
flatten
cutpoint t:$mem_v2 n:*u_data_ram* %i
cutpoint w:fill_data_r
memory_map
opt_clean
setundef -undriven -anyseq

[files]
txd_pkg.sv ../build/formal/pkg/txd_pkg.sv
../rtl/pkg/txd_config.svh
../rtl/lib/txd_fifo.sv
../rtl/lib/txd_macro_model.sv
../rtl/lib/macros/fakeram7_2048x39.sv
../rtl/lib/macros/fakeram7_256x256.sv
../rtl/lib/macros/fakeram7_256x32.sv
../rtl/lib/macros/fakeram7_64x25.sv
../rtl/lib/macros/fakeram7_64x256.sv
../rtl/lib/macros/fakeram_32x46.sv
../rtl/lib/macros/fakeram_512x8.sv
../rtl/lib/macros/fakeregfile_128x64.sv
../rtl/lib/macros/fakeregfile_32x46.sv
../rtl/lib/macros/fakeregfile_64x64.sv
../rtl/lib/txd_ram_1rw.sv
../rtl/lib/txd_ram_1r1w.sv
../rtl/l2/txd_l2_mshr.sv
../rtl/l2/txd_l2_replay.sv
../rtl/l2/txd_l2_bank.sv
txd_l2_bank_props.sv
