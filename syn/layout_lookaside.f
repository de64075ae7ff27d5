-f syn/layout_sizes.f
-f rtl/txd_lookaside.f
