# M32 against the match unit's follow-up queue
# The RAM and FIFO wrappers are the same on both sides, so they are boxed and compared at their pins
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I gold/rtl/pkg --top txd_match_follow gold/pkg/txd_pkg.sv gold/rtl/pkg/txd_regs_pkg.sv gold/rtl/match/txd_match_pkg.sv gold/rtl/lib/txd_fifo.sv gold/rtl/lib/txd_pipe_reg.sv gold/rtl/lib/txd_macro_model.sv gold/rtl/lib/macros/fakeram7_2048x39.sv gold/rtl/lib/macros/fakeram7_256x256.sv gold/rtl/lib/macros/fakeram7_256x32.sv gold/rtl/lib/macros/fakeram7_64x25.sv gold/rtl/lib/macros/fakeram7_64x256.sv gold/rtl/lib/macros/fakeram_32x46.sv gold/rtl/lib/macros/fakeram_512x8.sv gold/rtl/lib/macros/fakeregfile_128x64.sv gold/rtl/lib/macros/fakeregfile_32x46.sv gold/rtl/lib/macros/fakeregfile_64x64.sv  gold/rtl/lib/txd_ram_1r1w.sv gold/rtl/lib/txd_ram_1rw.sv gold/rtl/match/txd_match_follow.sv
hierarchy -top txd_match_follow
blackbox txd_ram_1r1w* txd_fifo*
hierarchy -top txd_match_follow
prep -top txd_match_follow
flatten
memory_map
opt_clean

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I gate/rtl/pkg --top txd_match_follow gate/pkg/txd_pkg.sv gate/rtl/pkg/txd_regs_pkg.sv gate/rtl/match/txd_match_pkg.sv gate/rtl/lib/txd_fifo.sv gate/rtl/lib/txd_pipe_reg.sv gate/rtl/lib/txd_macro_model.sv gate/rtl/lib/macros/fakeram7_2048x39.sv gate/rtl/lib/macros/fakeram7_256x256.sv gate/rtl/lib/macros/fakeram7_256x32.sv gate/rtl/lib/macros/fakeram7_64x25.sv gate/rtl/lib/macros/fakeram7_64x256.sv gate/rtl/lib/macros/fakeram_32x46.sv gate/rtl/lib/macros/fakeram_512x8.sv gate/rtl/lib/macros/fakeregfile_128x64.sv gate/rtl/lib/macros/fakeregfile_32x46.sv gate/rtl/lib/macros/fakeregfile_64x64.sv  gate/rtl/lib/txd_ram_1r1w.sv gate/rtl/lib/txd_ram_1rw.sv gate/rtl/match/txd_match_follow.sv
hierarchy -top txd_match_follow
blackbox txd_ram_1r1w* txd_fifo*
hierarchy -top txd_match_follow
prep -top txd_match_follow
flatten
memory_map
opt_clean

[strategy sat]
use sat
depth 5
