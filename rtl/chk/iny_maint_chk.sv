// Assertions for the register block and the recovery sequence.
module iny_maint_chk
  import iny_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic                     ports_open,
    input logic                     link_active,
    input logic                     link_up,
    input logic [     NumBanks-1:0] bank_swept,
    input logic [NumErrClasses-1:0] irq_status,
    input logic [NumErrClasses-1:0] irq_enable,
    input logic                     irq,

    // whole-cache flush and CLFlush trackers
    input logic                     flush_hold,
    input logic                     flush_busy,
    input logic                     cache_flushed_req,
    input logic     [ NumBanks-1:0] trackers_idle,
    input logic     [NumClfTrk-1:0] clf_busy,
    input logic     [NumClfTrk-1:0] clf_retiring,
    input logic     [ NumBanks-1:0] clf_gnt,
    input clf_trk_t                 clf_gnt_idx,
    input logic     [ NumBanks-1:0] clf_alloc_valid,
    input logic                     clf_cmpl_valid,
    input logic                     clf_timeout_take,
    input logic     [NumClfTrk-1:0] clf_timeout_ready,
    input logic     [          1:0] clf_err_valid,
    input cqid_t                    clf_timeout_tag,

    // orphans, ORPHAN_COUNT and ECC injection
    input logic [ NumRdTrk-1:0] rd_orphaned,
    input logic [ NumWrTrk-1:0] wr_orphaned,
    input logic [NumClfTrk-1:0] clf_orphaned,
    input logic                 cache_flushed_orphaned,
    input logic                 cache_flushed_busy,
    input logic                 cache_flushed_start,
    input logic [          8:0] orphan_count,
    input logic [ NumBanks-1:0] ecc_injected,
    input logic                 ecc_arm,
    // error events
    input logic       [NumErrSrc-1:0] err_valid,
    input err_event_t                 err      [NumErrSrc]
);

  localparam int unsigned OrphanDelay = 2;

  logic       other_orphans;
  logic [8:0] orphan_total;
  logic [1:0] since_reset;

  assign other_orphans = (rd_orphaned != '0) || (wr_orphaned != '0) || (clf_orphaned != '0);
  assign orphan_total = 9'($countones(
      rd_orphaned
  )) + 9'($countones(
      wr_orphaned
  )) + 9'($countones(
      clf_orphaned
  )) + 9'(cache_flushed_orphaned);

  logic [8:0] orphan_total_q[OrphanDelay];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 2'(OrphanDelay)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    orphan_total_q[0] <= orphan_total;
    for (int stage = 1; stage < OrphanDelay; stage++) begin
      orphan_total_q[stage] <= orphan_total_q[stage-1];
    end
  end

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable);

  a_no_wait_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_pready || !apb_psel);

  a_one_wait_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && !apb_pready |=> apb_pready);

  a_no_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr);

  a_active_after_open :
  assert property (@(posedge clk) disable iff (!rst_n) link_active |-> ports_open);

  // LINK ACTIVATION
  // A rise counts only after link_up was sampled low in the first cycle after reset or later, and only while
  // link_up has stayed high since.
  logic link_low_seen;
  logic link_rise_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_low_seen  <= 1'b0;
      link_rise_held <= 1'b0;
    end else begin
      link_low_seen  <= !link_up;
      link_rise_held <= link_up && (link_rise_held || link_low_seen);
    end
  end

  a_active_on_held_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_active ##1 link_active |-> $past(link_up && (link_rise_held || link_low_seen)));

  a_active_needs_link :
  assert property (@(posedge clk) disable iff (!rst_n) link_active |-> $past(link_up));

  a_open_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ports_open) |-> &bank_swept);

  a_open_after_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ports_open) |-> (trackers_idle == '1) && (clf_busy == '0));

  // WHOLE-CACHE FLUSH
  a_hold_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) flush_hold == flush_busy);

  a_cache_flushed_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_flushed_req |-> flush_hold && (clf_busy == '0) && (trackers_idle == '1));

  // CLFLUSH TRACKERS
  a_clf_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(clf_alloc_valid));

  a_clf_alloc_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (clf_alloc_valid & ~clf_gnt) == '0);

  a_clf_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (clf_alloc_valid != '0) |-> !clf_busy[clf_gnt_idx]);

  // A tracker completes once: it retires only while busy and is free the cycle after.
  a_clf_retire_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (clf_retiring & ~clf_busy) == '0);

  a_clf_retire_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(clf_retiring));

  a_clf_retire_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (clf_retiring != '0) |=> (clf_busy & $past(clf_retiring)) == '0);

  // A tracker completes at its retirement unless its timeout already answered.
  a_clf_cmpl_at_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      clf_cmpl_valid == (((clf_retiring & ~clf_orphaned) != '0) || clf_timeout_take));

  a_clf_timeout_alone :
  assert property (@(posedge clk) disable iff (!rst_n) clf_timeout_take |-> (clf_retiring == '0));

  // Timed-out trackers log lowest CQID first, then CacheFlushed, one event a cycle.
  a_clf_log_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(clf_err_valid));

  a_clf_log_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      clf_err_valid[0] |-> (clf_timeout_tag >= cqid_t'(CqidClfBase)) &&
      ((clf_timeout_ready & ((NumClfTrk'(1) << (clf_timeout_tag - cqid_t'(CqidClfBase))) - 1'b1)) == '0));

  a_cf_log_last :
  assert property (@(posedge clk) disable iff (!rst_n) clf_err_valid[1] |-> (clf_timeout_ready == '0));

  // ORPHANS
  a_clf_orphan_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (clf_orphaned & ~clf_busy) == '0);

  a_cf_orphan_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cache_flushed_orphaned |-> cache_flushed_busy);

  a_cf_start_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_flushed_start |-> !other_orphans && !cache_flushed_orphaned && !cache_flushed_busy);

  a_cf_req_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) cache_flushed_req && !cache_flushed_orphaned |-> !other_orphans);

  // The flush gives up in the cycle after it sees an orphan, so AXI traffic is released.
  a_flush_releases :
  assert property (@(posedge clk) disable iff (!rst_n) flush_busy && (other_orphans || cache_flushed_orphaned) |=>
                   ##1 !flush_busy);

  a_orphan_count :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset != 2'(OrphanDelay))
      orphan_count == orphan_total_q[OrphanDelay-1]);

  // ECC INJECTION
  a_arm_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_injected != '0) |=> !ecc_arm);

  a_inject_armed :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_injected != '0) |-> ecc_arm);

  // ERROR LOG
  for (genvar source = 0; source < NumErrSrc; source++) begin : g_err
    a_err_no_id :
    assert property (@(posedge clk) disable iff (!rst_n) err_valid[source] &&
        (err[source].err_class inside {ERR_ECC_UNCORRECTABLE, ERR_DIRTY_LOST, ERR_FLUSH}) |-> err[source].tag == '0);
  end

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_status & irq_enable)));

endmodule

bind iny_maint iny_maint_chk u_maint_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .ports_open(csr.ports_open),
    .link_active(csr.link_active),
    .link_up(link_up),
    .bank_swept(bank_swept),
    .irq_status(u_log.irq_status),
    .irq_enable(irq_enable),
    .irq(irq),
    .flush_hold(csr.flush_hold),
    .flush_busy(flush_busy),
    .cache_flushed_req(d2h.req_valid[ReqSrcMaint] && d2h.req[ReqSrcMaint].opcode == D2H_CACHE_FLUSHED),
    .trackers_idle(maint.trackers_idle),
    .clf_busy(maint.clf_busy),
    .clf_retiring(maint.clf_retiring),
    .clf_gnt(maint.clf_free_valid),
    .clf_gnt_idx(maint.clf_free_idx),
    .clf_alloc_valid(maint.clf_alloc_valid),
    .clf_cmpl_valid(cmpl.valid[CmplSrcMaint]),
    .clf_timeout_take(u_clflush.timeout_take),
    .clf_timeout_ready(u_clflush.timeout_ready),
    .clf_err_valid(clf_err_valid),
    .clf_timeout_tag(clf_err[0].tag),
    .rd_orphaned(rd_orphaned),
    .wr_orphaned(wr_orphaned),
    .clf_orphaned(clf_orphaned),
    .cache_flushed_orphaned(cache_flushed_orphaned),
    .cache_flushed_busy(cache_flushed_busy),
    .cache_flushed_start(cache_flushed_start),
    .orphan_count(orphan_count),
    .ecc_injected(events.ecc_injected),
    .ecc_arm(ecc_arm),
    .err_valid(events.err_valid),
    .err(events.err)
);
