rtl/chk/iny_axi_in_chk.sv
rtl/chk/iny_d2h_arb_chk.sv
rtl/chk/iny_data_chk.sv
rtl/chk/iny_data_inject_chk.sv
rtl/chk/iny_fifo_chk.sv
rtl/chk/iny_multi_push_fifo_chk.sv
rtl/chk/iny_h2d_rsp_chk.sv
rtl/chk/iny_h2d_data_chk.sv
rtl/chk/iny_h2d_err_chk.sv
rtl/chk/iny_maint_chk.sv
rtl/chk/iny_mshr_chk.sv
rtl/chk/iny_mshr_tick_chk.sv
rtl/chk/iny_ord_chk.sv
rtl/chk/iny_rt_install_chk.sv
rtl/chk/iny_snp_chk.sv
rtl/chk/iny_tag_chk.sv
rtl/chk/iny_tag_flags_chk.sv
rtl/chk/iny_tag_decide_chk.sv
rtl/chk/iny_tag_replay_chk.sv
rtl/chk/iny_tag_outcome_chk.sv
rtl/chk/iny_wb_chk.sv
rtl/chk/iny_perf_pkg.sv
rtl/chk/iny_perf_mon.sv
rtl/chk/iny_perf_s0.sv
rtl/chk/iny_perf_replay.sv
rtl/chk/iny_snp_perf.sv
rtl/chk/iny_cover_chk.sv
rtl/chk/iny_prop_wb.sv
rtl/chk/iny_prop_rd_cqid.sv
rtl/chk/iny_prop_clf_cqid.sv
rtl/chk/iny_prop_snp.sv
rtl/chk/iny_prop_replay.sv
