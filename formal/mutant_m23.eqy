# M23 against the pending-flow table
# The fault changes the read enables of the set RAMs, so no RAM is boxed. At
# eight sets and four segments every RAM and the start queue are flops.
[gold]
read_slang -D SYNTHESIS -D TXD_NUM_PAGES=4 -I gold/rtl/pkg --top txd_ingress_pft gold/pkg/txd_pkg.sv gold/rtl/lib/txd_fifo.sv gold/rtl/lib/txd_rr_arb.sv gold/rtl/lib/txd_ram_1r1w.sv gold/rtl/lib/txd_macro_model.sv gold/rtl/lib/macros/fakeregfile_32x46.sv gold/rtl/lib/macros/fakeregfile_64x64.sv gold/rtl/lib/macros/fakeregfile_128x64.sv gold/rtl/ingress/txd_ingress_queue.sv gold/rtl/ingress/txd_ingress_pft_sets.sv gold/rtl/ingress/txd_ingress_pft.sv
hierarchy -top txd_ingress_pft
prep -top txd_ingress_pft
flatten
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -D TXD_NUM_PAGES=4 -I gate/rtl/pkg --top txd_ingress_pft gate/pkg/txd_pkg.sv gate/rtl/lib/txd_fifo.sv gate/rtl/lib/txd_rr_arb.sv gate/rtl/lib/txd_ram_1r1w.sv gate/rtl/lib/txd_macro_model.sv gate/rtl/lib/macros/fakeregfile_32x46.sv gate/rtl/lib/macros/fakeregfile_64x64.sv gate/rtl/lib/macros/fakeregfile_128x64.sv gate/rtl/ingress/txd_ingress_queue.sv gate/rtl/ingress/txd_ingress_pft_sets.sv gate/rtl/ingress/txd_ingress_pft.sv
hierarchy -top txd_ingress_pft
prep -top txd_ingress_pft
flatten
memory_map
opt_clean
setundef -init -zero

# Compare only the ports, so that every partition holds its whole cone of state
[match *]
gold-nomatch /(?!i_|o_).*/
gate-nomatch /(?!i_|o_).*/

[strategy pdr]
use sby
engine abc scorr -F 2; pdr
depth 8
xprop off
