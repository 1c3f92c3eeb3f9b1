rtl/iny_pkg.sv
rtl/if/iny_lineop_if.sv
rtl/if/iny_wbuf_if.sv
rtl/if/iny_rdret_if.sv
rtl/if/iny_dataop_if.sv
rtl/if/iny_fill_if.sv
rtl/if/iny_linebuf_if.sv
rtl/if/iny_rt_if.sv
rtl/if/iny_wt_if.sv
rtl/if/iny_snp_if.sv
rtl/if/iny_h2d_rt_if.sv
rtl/if/iny_h2d_wt_if.sv
rtl/if/iny_h2d_maint_if.sv
rtl/if/iny_h2d_drop_if.sv
rtl/if/iny_d2h_if.sv
rtl/if/iny_cmpl_if.sv
rtl/if/iny_ord_if.sv
rtl/if/iny_csr_if.sv
rtl/if/iny_maint_if.sv
rtl/if/iny_event_if.sv
rtl/mem/iny_sram_1p.sv
rtl/mem/iny_sram_1p_reg.sv
rtl/mem/iny_sram_row.sv
rtl/mem/iny_rf_1r1w.sv
rtl/lib/iny_fifo.sv
rtl/lib/iny_multi_push_fifo.sv
rtl/lib/iny_lowest_one.sv
rtl/lib/iny_rr_pick.sv
rtl/lib/iny_rr_arb.sv
rtl/lib/iny_err_merge.sv
rtl/lib/iny_stale_count.sv
rtl/core/iny_tag_pkg.sv
rtl/core/iny_h2d_pkg.sv
rtl/core/iny_axi_burst.sv
rtl/core/iny_axi_burst_lines.sv
rtl/core/iny_axi_in.sv
rtl/core/iny_axi_in_rd.sv
rtl/core/iny_axi_in_wr.sv
rtl/core/iny_axi_in_lanes.sv
rtl/core/iny_d2h_arb.sv
rtl/core/iny_data.sv
rtl/core/iny_data_bank.sv
rtl/core/iny_h2d_rsp.sv
rtl/core/iny_h2d_data.sv
rtl/core/iny_h2d_err.sv
rtl/core/iny_h2d_in.sv
rtl/core/iny_clflush.sv
rtl/core/iny_maint.sv
rtl/core/iny_maint_flush.sv
rtl/core/iny_maint_log.sv
rtl/core/iny_mshr.sv
rtl/core/iny_mshr_bank.sv
rtl/core/iny_mshr_pick.sv
rtl/core/iny_mshr_req.sv
rtl/core/iny_mshr_fill.sv
rtl/core/iny_ord.sv
rtl/core/iny_secded_dec.sv
rtl/core/iny_secded_enc.sv
rtl/core/iny_age_matrix.sv
rtl/core/iny_snp.sv
rtl/core/iny_tag.sv
rtl/core/iny_tag_arb.sv
rtl/core/iny_tag_held.sv
rtl/core/iny_tag_sweep.sv
rtl/core/iny_tag_arrays.sv
rtl/core/iny_tag_lookup.sv
rtl/core/iny_tag_flags.sv
rtl/core/iny_tag_bank.sv
rtl/core/iny_tag_outcome.sv
rtl/core/iny_tag_decide.sv
rtl/core/iny_tag_decide_snoop.sv
rtl/core/iny_tag_plru.sv
rtl/core/iny_tag_replay.sv
rtl/core/iny_wb_alloc.sv
rtl/core/iny_wb_entry.sv
rtl/core/iny_wb_lines.sv
rtl/core/iny_wb_cam.sv
rtl/core/iny_wb.sv
rtl/core/iny_wb_unsent.sv
rtl/core/iny_wb_issue.sv
rtl/core/iny_wb_retire.sv
rtl/iny_dcoh.sv
