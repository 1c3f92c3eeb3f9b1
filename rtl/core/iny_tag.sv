// Tag unit: the hashed tag banks and their share of the vector interfaces.
module iny_tag
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    iny_lineop_if.bank lineop,
    iny_dataop_if.bank dataop,
    iny_rt_if.bank     rt,
    iny_wt_if.bank     wt,
    iny_snp_if.bank    snp,
    iny_maint_if.bank  maint,
    iny_cmpl_if.source cmpl,
    iny_csr_if.unit    csr,
    iny_event_if.bank  events
);

  // BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic cmpl_valid;
    completion_t cmpl_payload;

    iny_tag_bank #(
        .Bank(b)
    ) u_bank (
        .clk                  (clk),
        .rst_n                (rst_n),
        .port_valid           (lineop.valid[b]),
        .port_op              (lineop.op[b]),
        .port_ready           (lineop.ready[b]),
        .dop_valid            (dataop.valid[b]),
        .dop                  (dataop.op[b]),
        .dop_credit           (dataop.credit[b]),
        .rt_lookup_valid      (rt.lookup_valid[b]),
        .rt_lookup_line       (rt.lookup_line[b]),
        .rt_match_valid       (rt.match_valid[b]),
        .rt_match_idx         (rt.match_idx[b]),
        .rt_busy              (rt.busy[b*RdTrkPerBank+:RdTrkPerBank]),
        .rt_go_received       (rt.go_received[b*RdTrkPerBank+:RdTrkPerBank]),
        .rt_orphaned          (rt.orphaned[b*RdTrkPerBank+:RdTrkPerBank]),
        .rt_at_limit          (rt.at_limit[b*RdTrkPerBank+:RdTrkPerBank]),
        .rt_data_done         (rt.data_done[b*RdTrkPerBank+:RdTrkPerBank]),
        .rt_change            (rt.change[b]),
        .rt_free_valid        (rt.free_valid[b]),
        .rt_alloc_valid       (rt.alloc_valid[b]),
        .rt_alloc             (rt.alloc[b]),
        .rt_install_valid     (rt.install_valid[b]),
        .rt_install_ready     (rt.install_ready[b]),
        .rt_install           (rt.install[b]),
        .rt_retire_valid      (rt.retire_valid[b]),
        .rt_retire_idx        (rt.retire_idx[b]),
        .wt_lookup_valid      (wt.lookup_valid[b]),
        .wt_lookup_line       (wt.lookup_line[b]),
        .wt_match_valid       (wt.match_valid[b]),
        .wt_match_idx         (wt.match_idx[b]),
        .wt_busy              (wt.busy),
        .wt_retiring          (wt.retiring),
        .wt_is_evict          (wt.is_evict),
        .wt_is_dirty          (wt.is_dirty),
        .wt_req_issued        (wt.req_issued),
        .wt_pull_committed    (wt.pull_committed),
        .wt_data_left         (wt.data_left),
        .wt_orphaned          (wt.orphaned),
        .wt_change            (wt.change),
        .wt_held_write_valid  (wt.held_write_valid[b]),
        .wt_held_victim_valid (wt.held_victim_valid[b]),
        .wt_write_want        (wt.write_want[b]),
        .wt_refill_write      (wt.refill_write[b]),
        .wt_refill_victim     (wt.refill_victim[b]),
        .wt_refill_idx        (wt.refill_idx[b]),
        .wt_held_drop         (wt.held_drop),
        .wt_alloc_valid       (wt.alloc_valid[b]),
        .wt_alloc_idx         (wt.alloc_idx[b]),
        .wt_alloc             (wt.alloc[b]),
        .wt_return_valid      (wt.return_valid[b]),
        .wt_return_idx        (wt.return_idx[b]),
        .wt_weak_want         (wt.weak_want[b]),
        .wt_weak_slot_valid   (wt.weak_slot_valid[b]),
        .wt_weak_grant        (wt.weak_grant[b]),
        .wt_weak_recall       (wt.weak_recall),
        .wt_weak_return       (wt.weak_return[b]),
        .wt_snoop_valid       (wt.snoop_valid[b]),
        .wt_snoop_idx         (wt.snoop_idx[b]),
        .wt_snoop_cancel      (wt.snoop_cancel[b]),
        .wt_snoop_take_data   (wt.snoop_take_data[b]),
        .wt_snoop_uqid        (wt.snoop_uqid[b]),
        .snp_op_valid         (snp.op_valid[b]),
        .snp_op               (snp.op[b]),
        .snp_next_valid       (snp.next_valid[b]),
        .snp_next_half        (snp.next_half[b]),
        .snp_op_ready         (snp.op_ready[b]),
        .snp_result_valid     (snp.result_valid[b]),
        .snp_result           (snp.result[b]),
        .maint_op_valid       (maint.op_valid[b]),
        .maint_op             (maint.op[b]),
        .maint_op_ready       (maint.op_ready[b]),
        .flush_result         (maint.flush_result[b]),
        .flush_again          (maint.flush_again[b]),
        .clf_lookup_valid     (maint.lookup_valid[b]),
        .clf_lookup_line      (maint.lookup_line[b]),
        .clf_match_valid      (maint.match_valid[b]),
        .clf_match_idx        (maint.match_idx[b]),
        .clf_busy             (maint.clf_busy),
        .clf_retiring         (maint.clf_retiring),
        .clf_orphaned         (maint.clf_orphaned),
        .clf_req              (maint.clf_req[b]),
        .clf_gnt              (maint.clf_free_valid[b]),
        .clf_alloc_valid      (maint.clf_alloc_valid[b]),
        .clf_alloc_line       (maint.clf_alloc_line[b]),
        .clf_alloc_port       (maint.clf_alloc_port[b]),
        .clf_alloc_burst      (maint.clf_alloc_burst[b]),
        .trackers_idle        (maint.trackers_idle[b]),
        .sweep_lost           (maint.sweep_lost[b]),
        .sweep_lost_line      (maint.sweep_lost_line[b]),
        .cache_flushed_pending(maint.cache_flushed_pending),
        .cmpl_valid           (cmpl_valid),
        .cmpl                 (cmpl_payload),
        .ctrl                 (csr.ctrl),
        .link_active          (csr.link_active),
        .flush_hold           (csr.flush_hold),
        .ev_lookup            (events.lookup[b]),
        .ev_hit               (events.hit[b]),
        .ev_miss              (events.miss[b]),
        .ev_eviction          (events.eviction[b])
    );

    // Lanes 0..NumBanks-1 of the completion interface belong to the banks.
    assign cmpl.valid[b] = cmpl_valid;
    assign cmpl.cmpl[b]  = cmpl_payload;
  end

  // The maintenance unit keeps the index of the CLFlush tracker it grants.
  /* verilator lint_off UNUSEDSIGNAL */
  clf_trk_t unused_clf_idx;
  assign unused_clf_idx = maint.clf_free_idx;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
