-f dv/lookaside/files.f
dv/top/txd_page_alloc_mon.sv
dv/top/txd_page_free_mon.sv
