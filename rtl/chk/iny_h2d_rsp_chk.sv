// Assertions for the H2D Rsp buffer, credits, apply latency and write CQID table.
module iny_h2d_rsp_chk
  import iny_pkg::*;
#(
    parameter int unsigned RspCreditW = 4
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
    input err_class_e                apply_class          [2],
    input logic     [           1:0] apply_rd_named,
    input logic     [RspCreditW-1:0] credit_pending,

    // write CQID table
    input logic     [NumWrCqid-1:0] wr_bound,
    input wr_trk_t                  wr_entry     [NumWrCqid],
    input logic                     bind_valid,
    input wr_cqid_t                 bind_cqid,
    input logic     [          1:0] release_valid,
    input wr_cqid_t                 release_cqid [        2],
    input logic     [ NumWrTrk-1:0] wt_busy,
    input logic     [ NumWrTrk-1:0] wt_expect_rsp
);

  // HOST CREDIT MODEL
  // Credits the sender holds, counted from the returns and the accepted messages.
  int rsp_host_credits;
  int rsp_accepted;
  int rsp_total;

  assign rsp_accepted = int'(rsp_accept[0]) + int'(rsp_accept[1]);
  assign rsp_total = rsp_host_credits + int'(h2d_rsp_credit_return) + int'(credit_pending) +
      int'(check_valid[0]) + int'(check_valid[1]) + int'(apply_valid[0]) + int'(apply_valid[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      rsp_host_credits <= 0;
    end else begin
      rsp_host_credits <= rsp_host_credits + int'(h2d_rsp_credit_return) - rsp_accepted;
    end
  end

  // LINK SIDE
  a_rsp_ready_on_link :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_rsp_ready == link_active);

  a_rsp_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_rsp1_valid |-> h2d_rsp0_valid);

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_accepted <= rsp_host_credits);

  a_rsp_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_total <= int'(H2dRspDepth));

  a_rsp_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n) link_active && link_active_q |-> rsp_total == int'(H2dRspDepth));

  a_rsp_no_credit_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active_q |-> (h2d_rsp_credit_return == '0));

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

    // Only GO_WritePull_Drop is an illegal drop, and it always is on a busy read tracker.
    a_drop_class_opcode :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_drop[lane] && (apply_class[lane] == ERR_ILLEGAL_DROP) |-> apply_rsp[lane].opcode == H2D_GO_WRITE_PULL_DROP);

    a_drop_class_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_drop[lane] && (apply_class[lane] != ERR_ILLEGAL_DROP) |-> apply_class[lane] == ERR_PROTOCOL);

    a_drop_class_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_drop[lane] && apply_rd_named[lane] && (apply_rsp[lane].opcode == H2D_GO_WRITE_PULL_DROP) |->
        apply_class[lane] == ERR_ILLEGAL_DROP);
  end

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

endmodule

bind iny_h2d_rsp iny_h2d_rsp_chk #(
    .RspCreditW(RspCreditW)
) u_h2d_rsp_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_active          (link_active),
    .link_active_q        (link_active_q),
    .h2d_rsp0_valid       (h2d_rsp0_valid),
    .h2d_rsp1_valid       (h2d_rsp1_valid),
    .h2d_rsp_ready        (h2d_rsp_ready),
    .h2d_rsp_credit_return(h2d_rsp_credit_return),
    .rsp_accept           (rsp_accept),
    .rsp_in               (rsp_in),
    .check_valid          (check_valid),
    .apply_valid          (apply_valid),
    .apply_rsp            (apply_rsp),
    .apply_forward        (apply_forward),
    .rsp_drop             (rsp_drop),
    .apply_class          (apply_class),
    .apply_rd_named       (apply_rd_named),
    .credit_pending       (credit_pending),
    .wr_bound             (wr_bound),
    .wr_entry             (wr_entry),
    .bind_valid           (h2d_wt.bind_valid),
    .bind_cqid            (h2d_wt.bind_cqid),
    .release_valid        (h2d_wt.release_valid),
    .release_cqid         (h2d_wt.release_cqid),
    .wt_busy              (h2d_wt.busy),
    .wt_expect_rsp        (h2d_wt.expect_rsp)
);
