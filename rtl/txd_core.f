+incdir+rtl/pkg
rtl/pkg/txd_pkg.sv
rtl/pkg/txd_regs_pkg.sv
rtl/pkg/txd_cluster_pkg.sv
rtl/ctrl/txd_ctrl_pkg.sv
rtl/fcm/txd_fcm_pkg.sv
rtl/match/txd_match_pkg.sv
rtl/lib/txd_fifo.sv
rtl/lib/txd_pipe_reg.sv
rtl/lib/txd_macro_model.sv
rtl/lib/macros/fakeram7_2048x39.sv
rtl/lib/macros/fakeram7_256x256.sv
rtl/lib/macros/fakeram7_256x32.sv
rtl/lib/macros/fakeram7_64x25.sv
rtl/lib/macros/fakeram7_64x256.sv
rtl/lib/macros/fakeram_32x46.sv
rtl/lib/macros/fakeram_512x8.sv
rtl/lib/macros/fakeregfile_128x64.sv
rtl/lib/macros/fakeregfile_32x46.sv
rtl/lib/macros/fakeregfile_64x64.sv
rtl/lib/txd_ram_1r1w.sv
rtl/lib/txd_ram_1rw.sv
rtl/lib/txd_rr_arb.sv
rtl/l2/txd_l2_credits.sv
rtl/l2/txd_l2_req_port.sv
rtl/cluster/txd_accept_out.sv
rtl/cluster/txd_bank_arb.sv
rtl/cluster/txd_cluster.sv
rtl/cluster/txd_hot_arb.sv
rtl/cluster/txd_hot_table.sv
rtl/cluster/txd_l1.sv
rtl/cluster/txd_l1_bank.sv
rtl/cluster/txd_lane_queue.sv
rtl/cluster/txd_mshr.sv
rtl/cluster/txd_mshr_lane.sv
rtl/cluster/txd_opcoll_fetch.sv
rtl/cluster/txd_opcoll_shadow.sv
rtl/cluster/txd_opcoll_steps.sv
rtl/cluster/txd_opcoll_wake.sv
rtl/cluster/txd_opcoll.sv
rtl/cluster/txd_page_report.sv
rtl/cluster/txd_warp_sched.sv
rtl/cluster/txd_win_fetch.sv
rtl/cluster/txd_writeback.sv
rtl/cluster/txd_xpipe.sv
rtl/cluster/txd_xpipe_addr.sv
rtl/ctrl/txd_commit_seq.sv
rtl/ctrl/txd_reload_queue.sv
rtl/ctrl/txd_parity_log.sv
rtl/ctrl/txd_counters.sv
rtl/ctrl/txd_ctrl.sv
rtl/ctrl/txd_ctrl_axil.sv
rtl/ctrl/txd_ctrl_slot_regs.sv
rtl/ctrl/txd_ctrl_regs.sv
rtl/ctrl/txd_version_mgr.sv
rtl/fcm/txd_ctx_sweep_ram.sv
rtl/fcm/txd_ctx_pins.sv
rtl/fcm/txd_ctx_lookup.sv
rtl/fcm/txd_ctx_writer.sv
rtl/fcm/txd_ctx_cache.sv
rtl/fcm/txd_fcm.sv
rtl/fcm/txd_fcm_finish.sv
rtl/fcm/txd_fcm_create.sv
rtl/fcm/txd_fcm_start.sv
rtl/ingress/txd_ingress.sv
rtl/ingress/txd_ingress_pft_sets.sv
rtl/ingress/txd_ingress_pft.sv
rtl/ingress/txd_ingress_queue.sv
rtl/ingress/txd_ingress_seg.sv
rtl/ingress/txd_payload_buf.sv
rtl/ingress/txd_page_walk.sv
rtl/ingress/txd_page_free.sv
rtl/l2/txd_axi_master.sv
rtl/l2/txd_l2.sv
rtl/l2/txd_l2_mshr.sv
rtl/l2/txd_l2_replay.sv
rtl/l2/txd_l2_bank.sv
rtl/match/txd_match.sv
rtl/match/txd_match_intake.sv
rtl/match/txd_match_follow.sv
rtl/match/txd_match_head_sel.sv
rtl/match/txd_match_pop_q.sv
rtl/match/txd_match_bank.sv
rtl/match/txd_match_merge.sv
rtl/match/txd_match_pool.sv
rtl/match/txd_match_walk.sv
rtl/top/txd_core.sv
