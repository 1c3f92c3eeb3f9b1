// Assertions for the H2D input buffers, credits and apply latency.
module iny_h2d_in_chk
  import iny_pkg::*;
#(
    parameter int unsigned RspCreditW  = 4,
    parameter int unsigned DataCreditW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic link_active,
    input logic link_active_q,

    input logic                      h2d_rsp0_valid,
    input logic                      h2d_rsp1_valid,
    input logic                      h2d_rsp_ready,
    input logic     [           1:0] h2d_rsp_credit_return,
    input logic     [           1:0] rsp_accept,
    input h2d_rsp_t                  rsp_in               [2],
    input logic     [           1:0] check_valid,
    input logic     [           1:0] apply_valid,
    input h2d_rsp_t                  apply_rsp            [2],
    input logic     [           1:0] apply_forward,
    input logic     [           1:0] rsp_drop,
    input logic     [RspCreditW-1:0] rsp_credit_pending,

    input logic                   h2d_data_valid,
    input logic                   h2d_data_ready,
    input logic                   h2d_data_credit_return,
    input logic                   data_check_valid,
    input logic                   data_apply_valid,
    input logic                   data_forward,
    input logic                   data_drop,
    input logic [DataCreditW-1:0] data_credit_pending,

    // write CQID table
    input logic     [NumWrCqid-1:0] wr_bound,
    input wr_trk_t                  wr_entry     [NumWrCqid],
    input logic                     bind_valid,
    input wr_cqid_t                 bind_cqid,
    input logic     [          1:0] release_valid,
    input wr_cqid_t                 release_cqid [        2],
    input logic     [ NumWrTrk-1:0] wt_busy,
    input logic     [ NumWrTrk-1:0] wt_expect_rsp,

    // error log lines
    input h2d_rsp_t                  check_rsp      [       2],
    input cqid_t                     data_check_cqid,
    input logic       [NumRdTrk-1:0] rd_busy,
    input logic       [NumBanks-1:0] rd_alloc_valid,
    input rd_trk_t                   rd_alloc_idx   [NumBanks],
    input line_addr_t                rd_alloc_line  [NumBanks],
    input logic       [         2:0] err_push,
    input logic       [         2:0] err_taken,
    input logic                      err_out_valid,
    input line_addr_t                err_out_line
);

  // HOST CREDIT MODEL
  // Credits the sender holds, counted from the returns and the accepted messages.
  int rsp_host_credits;
  int data_host_credits;
  int rsp_accepted;
  int rsp_total;
  int data_total;

  assign rsp_accepted = int'(rsp_accept[0]) + int'(rsp_accept[1]);
  assign rsp_total = rsp_host_credits + int'(h2d_rsp_credit_return) + int'(rsp_credit_pending) +
      int'(check_valid[0]) + int'(check_valid[1]) + int'(apply_valid[0]) + int'(apply_valid[1]);
  assign data_total = data_host_credits + int'(h2d_data_credit_return) + int'(data_credit_pending) +
      int'(data_check_valid) + int'(data_apply_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      rsp_host_credits  <= 0;
      data_host_credits <= 0;
    end else begin
      rsp_host_credits  <= rsp_host_credits + int'(h2d_rsp_credit_return) - rsp_accepted;
      data_host_credits <= data_host_credits + int'(h2d_data_credit_return) - int'(h2d_data_valid && h2d_data_ready);
    end
  end

  // LINK SIDE
  a_rsp_ready_on_link :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_rsp_ready == link_active);

  a_data_ready_on_link :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_data_ready == link_active);

  a_rsp_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_rsp1_valid |-> h2d_rsp0_valid);

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_accepted <= rsp_host_credits);

  a_data_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (h2d_data_valid && h2d_data_ready) |-> (data_host_credits > 0));

  a_rsp_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_total <= int'(H2dRspDepth));

  a_rsp_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) link_active && link_active_q |-> rsp_total == int'(H2dRspDepth));

  a_data_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) data_total <= int'(H2dDataDepth));

  a_data_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active && link_active_q |-> data_total == int'(H2dDataDepth));

  a_no_credit_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_active_q |-> (h2d_rsp_credit_return == '0) && !h2d_data_credit_return);

  // APPLY LATENCY
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // acceptance history, one entry per cycle of apply latency
    logic  [H2dRspApplyLatency-1:0] accepted_history;
    cqid_t                          cqid_history     [H2dRspApplyLatency];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accepted_history <= '0;
      end else begin
        accepted_history <= {accepted_history[H2dRspApplyLatency-2:0], rsp_accept[lane]};
      end
    end

    always_ff @(posedge clk) begin
      cqid_history[0] <= rsp_in[lane].cqid;
      for (int stage = 1; stage < H2dRspApplyLatency; stage++) cqid_history[stage] <= cqid_history[stage-1];
    end

    a_apply_latency :
    assert property (@(posedge clk) disable iff (!rst_n) apply_valid[lane] == accepted_history[H2dRspApplyLatency-1]);

    a_apply_same_message :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply_valid[lane] |-> (apply_rsp[lane].cqid == cqid_history[H2dRspApplyLatency-1]));

    a_apply_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply_valid[lane] && link_active |-> (apply_forward[lane] ^ rsp_drop[lane]));

    a_apply_closed :
    assert property (@(posedge clk) disable iff (!rst_n) !link_active |-> !apply_forward[lane] && !rsp_drop[lane]);

    a_apply_accepted :
    assert property (@(posedge clk) disable iff (!rst_n) (apply_forward[lane] || rsp_drop[lane]) |-> apply_valid[lane]);
  end

  a_data_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_data_valid && h2d_data_ready) |-> ##2 data_apply_valid && (!link_active || (data_forward ^ data_drop)));

  a_data_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |-> !data_forward && !data_drop);

  a_data_out_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (data_forward || data_drop) |-> data_apply_valid);

  // WRITE CQID TABLE
  // A bound CQID names a busy tracker whose request is out, until the cycle of its release, and no two
  // bound CQIDs name one tracker.
  logic [NumWrCqid-1:0] releasing;
  logic [NumWrCqid-1:0] stale;
  logic [ NumWrTrk-1:0] named;
  logic                 named_twice;

  always_comb begin
    releasing = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (release_valid[lane]) releasing[release_cqid[lane]] = 1'b1;
    end
    named       = '0;
    named_twice = 1'b0;
    stale       = '0;
    for (int c = 0; c < NumWrCqid; c++) begin
      if (wr_bound[c] && !releasing[c]) begin
        if (named[wr_entry[c]]) named_twice = 1'b1;
        named[wr_entry[c]] = 1'b1;
        stale[c] = !wt_busy[wr_entry[c]] || !wt_expect_rsp[wr_entry[c]];
      end
    end
  end

  a_wr_bind_unbound :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) bind_valid |-> !wr_bound[bind_cqid]);

  a_wr_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (releasing & ~wr_bound) == '0);

  a_wr_table_live :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) stale == '0);

  a_wr_table_one_each :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) !named_twice);

  // READ-TRACKER LINE LOG
  // A dropped message that names a busy read tracker in the check stage logs the line of that
  // tracker. Expected lines follow each error queue in order and meet the log output three cycles
  // after the grant.
  localparam int unsigned NumErrInputs = 3;
  localparam int unsigned GrantToLog = 3;
  localparam int unsigned FlatW = $clog2(NumRdTrk);

  typedef struct packed {
    logic       named;
    line_addr_t line;
  } expected_t;

  line_addr_t trk_line         [    NumRdTrk];
  expected_t  check_expected   [NumErrInputs];
  expected_t  apply_expected   [NumErrInputs];
  expected_t  expected_queue   [NumErrInputs] [$];
  expected_t  granted_expected;
  logic       granted_any;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (rd_alloc_valid[b]) trk_line[b*RdTrkPerBank+int'(rd_alloc_idx[b])] <= rd_alloc_line[b];
    end
  end

  function automatic expected_t expected_of(cqid_t cqid, logic [NumRdTrk-1:0] busy);
    logic [FlatW-1:0] flat;
    expected_t result;
    flat = FlatW'(cqid[6+:BankW]) * FlatW'(RdTrkPerBank) + FlatW'(cqid[5:0]);
    result.named = (int'(cqid) < CqidWrBase) && (int'(cqid[5:0]) < RdTrkPerBank) && busy[flat];
    result.line = result.named ? trk_line[flat] : '0;
    return result;
  endfunction

  always_comb begin
    check_expected[0] = expected_of(check_rsp[0].cqid, rd_busy);
    check_expected[1] = expected_of(check_rsp[1].cqid, rd_busy);
    check_expected[2] = expected_of(data_check_cqid, rd_busy);
  end

  always_ff @(posedge clk) begin
    for (int src = 0; src < NumErrInputs; src++) apply_expected[src] <= check_expected[src];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int src = 0; src < NumErrInputs; src++) expected_queue[src].delete();
    end else begin
      for (int src = 0; src < NumErrInputs; src++) begin
        if (err_taken[src] && (expected_queue[src].size() != 0)) void'(expected_queue[src].pop_front());
        if (err_push[src]) expected_queue[src].push_back(apply_expected[src]);
      end
    end
  end

  always_comb begin
    granted_expected = '0;
    granted_any = 1'b0;
    for (int src = 0; src < NumErrInputs; src++) begin
      if (err_taken[src] && (expected_queue[src].size() != 0)) begin
        granted_expected = expected_queue[src][0];
        granted_any = 1'b1;
      end
    end
  end

  a_err_taken_queued :
  assert property (@(posedge clk) disable iff (!rst_n) (err_taken != '0) |-> granted_any);

  expected_t                  logged_expected[GrantToLog];
  logic      [GrantToLog-1:0] logged_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      logged_any <= '0;
    end else begin
      logged_any <= {logged_any[GrantToLog-2:0], granted_any};
    end
  end

  always_ff @(posedge clk) begin
    logged_expected[0] <= granted_expected;
    for (int stage = 1; stage < GrantToLog; stage++) logged_expected[stage] <= logged_expected[stage-1];
  end

  a_err_log_latency :
  assert property (@(posedge clk) disable iff (!rst_n) err_out_valid == logged_any[GrantToLog-1]);

  a_err_log_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_out_valid && logged_expected[GrantToLog-1].named |-> (err_out_line == logged_expected[GrantToLog-1].line));

endmodule

bind iny_h2d_in iny_h2d_in_chk #(
    .RspCreditW (RspCreditW),
    .DataCreditW(DataCreditW)
) u_h2d_in_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .link_active           (link_active_now),
    .link_active_q         (link_active_q),
    .h2d_rsp0_valid        (h2d_rsp0_valid),
    .h2d_rsp1_valid        (h2d_rsp1_valid),
    .h2d_rsp_ready         (h2d_rsp_ready),
    .h2d_rsp_credit_return (h2d_rsp_credit_return),
    .rsp_accept            (rsp_accept),
    .rsp_in                (rsp_in),
    .check_valid           (check_valid),
    .apply_valid           (apply_valid),
    .apply_rsp             (apply_rsp),
    .apply_forward         (apply_forward),
    .rsp_drop              (rsp_drop),
    .rsp_credit_pending    (rsp_credit_pending),
    .h2d_data_valid        (h2d_data_valid),
    .h2d_data_ready        (h2d_data_ready),
    .h2d_data_credit_return(h2d_data_credit_return),
    .data_check_valid      (data_check_valid),
    .data_apply_valid      (data_apply_valid),
    .data_forward          (data_forward),
    .data_drop             (data_drop),
    .data_credit_pending   (data_credit_pending),
    .wr_bound              (wr_bound),
    .wr_entry              (wr_entry),
    .bind_valid            (h2d_wt.bind_valid),
    .bind_cqid             (h2d_wt.bind_cqid),
    .release_valid         (h2d_wt.release_valid),
    .release_cqid          (h2d_wt.release_cqid),
    .wt_busy               (h2d_wt.busy),
    .wt_expect_rsp         (h2d_wt.expect_rsp),
    .check_rsp             (check_rsp),
    .data_check_cqid       (data_check_cqid),
    .rd_busy               (h2d_rt.busy),
    .rd_alloc_valid        (h2d_rt.alloc_valid),
    .rd_alloc_idx          (h2d_rt.alloc_idx),
    .rd_alloc_line         (h2d_rt.alloc_line),
    .err_push              (err_push),
    .err_taken             (err_taken),
    .err_out_valid         (out_valid),
    .err_out_line          (out_err.line)
);
