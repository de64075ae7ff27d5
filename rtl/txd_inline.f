-f rtl/txd_core.f
rtl/egress/txd_egress_inline.sv
rtl/top/txd_inline_top.sv
