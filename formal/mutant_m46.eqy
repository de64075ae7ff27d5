# M46 against the match unit's walkers
# The arbiters, the request register and the line buffer are the same on both sides, so they are boxed and compared at their pins
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I gold/rtl/pkg --top txd_match_walk gold/pkg/txd_pkg.sv gold/rtl/match/txd_match_pkg.sv gold/rtl/lib/txd_rr_arb.sv gold/rtl/lib/txd_pipe_reg.sv gold/rtl/lib/txd_macro_model.sv gold/rtl/lib/macros/fakeram7_64x256.sv gold/rtl/lib/macros/fakeregfile_64x64.sv gold/rtl/lib/macros/fakeregfile_128x64.sv gold/rtl/lib/macros/fakeregfile_32x46.sv gold/rtl/lib/txd_ram_1r1w.sv gold/rtl/match/txd_match_walk.sv
hierarchy -top txd_match_walk
blackbox txd_ram_1r1w* txd_rr_arb* txd_pipe_reg*
hierarchy -top txd_match_walk
prep -top txd_match_walk
flatten
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I gate/rtl/pkg --top txd_match_walk gate/pkg/txd_pkg.sv gate/rtl/match/txd_match_pkg.sv gate/rtl/lib/txd_rr_arb.sv gate/rtl/lib/txd_pipe_reg.sv gate/rtl/lib/txd_macro_model.sv gate/rtl/lib/macros/fakeram7_64x256.sv gate/rtl/lib/macros/fakeregfile_64x64.sv gate/rtl/lib/macros/fakeregfile_128x64.sv gate/rtl/lib/macros/fakeregfile_32x46.sv gate/rtl/lib/txd_ram_1r1w.sv gate/rtl/match/txd_match_walk.sv
hierarchy -top txd_match_walk
blackbox txd_ram_1r1w* txd_rr_arb* txd_pipe_reg*
hierarchy -top txd_match_walk
prep -top txd_match_walk
flatten
memory_map
opt_clean
setundef -init -zero

# Leave the chain index, its valid flag and the predecessor it loads
# unmatched. They differ only when a walk starts with no open chain, and the
# proof must then find that a predecessor is read only while its wait flag
# is set, which the wait flags' partition holds as state.
[match *]
gold-nomatch /chain_idx.*|chain_any.*|pred_r.*/
gate-nomatch /chain_idx.*|chain_any.*|pred_r.*/

# Keep each walker field and the event record in one partition
[collect *]
group /wait_r.*/
group /state_r.*/
group /item_r.*/
group /base_r.*/
group /addr_r.*/
group /remain_r.*/
group /rule_r.*/
group /resp_.*/
group /req_.*/
group /idle.*|finish.*|emit_want.*|chain_tail.*/
group /ev_.*|o_event.*/

[strategy pdr]
use sby
engine abc pdr
depth 8
xprop off
