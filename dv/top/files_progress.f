-f dv/top/files.f
dv/top/txd_ready_wait_mon.sv
dv/top/txd_issue_mon.sv
