// Assertions for the snoop trackers.
module iny_snp_chk
  import iny_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          link_active,
    input logic                          h2d_req_valid,
    input logic                          h2d_req_ready,
    input h2d_req_op_e                   h2d_req_opcode,
    input uqid_t                         h2d_req_uqid,
    input line_addr_t                    h2d_req_addr,
    input logic                          h2d_req_credit_return,
    input logic                          accept_legal,
    input snp_trk_t                      free_idx,
    input logic          [NumSnpTrk-1:0] busy,
    input logic          [NumSnpTrk-1:0] retire,
    input logic          [ NumBanks-1:0] op_valid,
    input logic          [ NumBanks-1:0] op_ready,
    input snoop_op_t                     op                   [ NumBanks],
    input logic          [ NumBanks-1:0] result_valid,
    input snoop_result_t                 result               [ NumBanks],
    input logic                          rsp_valid,
    input d2h_rsp_t                      rsp,
    input logic                          rsp_ready,
    input logic          [NumSnpTrk-1:0] rsp_grant,
    input logic          [NumSnpTrk-1:0] rsp_pending,
    input logic          [NumSnpTrk-1:0] older                [NumSnpTrk],
    input logic                          snp_data_valid,
    input d2h_data_t                     snp_data,
    input logic                          snp_data_ready
);

  localparam int unsigned CreditW = $clog2(NumSnpTrk + 1) + 2;

  // SHADOW STATE
  logic [         31:0] cycle;
  logic [         31:0] accepted_at [NumSnpTrk];
  logic [NumSnpTrk-1:0] answered;
  logic [  CreditW-1:0] outstanding;
  logic [  CreditW-1:0] free_count;

  assign free_count = CreditW'($countones(~busy));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  snoop_op_t accepted_op[NumSnpTrk];

  always_ff @(posedge clk) begin
    if (accept_legal) begin
      accepted_at[free_idx] <= cycle;
      accepted_op[free_idx] <= '{free_idx, h2d_req_opcode, h2d_req_addr, h2d_req_uqid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      answered    <= '0;
      outstanding <= '0;
    end else begin
      if (rsp_valid && rsp_ready) answered <= answered | rsp_grant;
      if (accept_legal) answered[free_idx] <= 1'b0;
      outstanding <= outstanding + CreditW'(h2d_req_credit_return) - CreditW'(h2d_req_valid && h2d_req_ready);
    end
  end

  // RESPONSE AGE
  // Ages come from the accept cycles recorded here, never from the age matrix. A fresh pick is one made in a
  // cycle after an offer was taken or when none was shown. A held offer stays put even when an older response
  // arrives behind it, which the stable-offer check covers.
  logic [31:0] age               [NumSnpTrk];
  logic [31:0] grant_age;
  logic        offer_held;
  logic        fresh_pick_oldest;
  logic        age_order_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= rsp_valid && !rsp_ready;
    end
  end

  always_comb begin
    grant_age = '0;
    for (int i = 0; i < NumSnpTrk; i++) begin
      age[i] = cycle - accepted_at[i];
      if (rsp_grant[i]) grant_age = grant_age | age[i];
    end
  end

  always_comb begin
    fresh_pick_oldest = 1'b1;
    for (int i = 0; i < NumSnpTrk; i++) begin
      if (rsp_pending[i] && (age[i] > grant_age)) fresh_pick_oldest = 1'b0;
    end
  end

  always_comb begin
    age_order_ok = 1'b1;
    for (int i = 0; i < NumSnpTrk; i++) begin
      for (int j = 0; j < NumSnpTrk; j++) begin
        if (busy[i] && busy[j] && (i != j) && (older[i][j] != (age[j] > age[i]))) age_order_ok = 1'b0;
      end
    end
  end

  a_rsp_grant_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (rsp_grant & ~rsp_pending) == '0);

  a_rsp_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   (rsp_valid && !offer_held) |-> fresh_pick_oldest);

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) age_order_ok);

  // CREDITS
  a_credits_within_free :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) outstanding <= free_count);

  a_req_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   (h2d_req_valid && h2d_req_ready) |-> (outstanding != '0));

  // ANSWERS
  a_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   (rsp_valid && rsp_ready) |-> ((answered & rsp_grant) == '0));

  a_rsp_one_tracker :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) rsp_valid |-> $onehot(rsp_grant));

  a_free_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (retire & ~answered) == '0);

  // BANK ENTRY
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    snoop_op_t bank_op;
    snoop_op_t bank_op_q;

    assign bank_op = op[b];

    always_ff @(posedge clk) bank_op_q <= bank_op;

    a_result_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active) result_valid[b] |-> busy[result[b].snp_trk]);

    a_apply_latency :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                     op_valid[b] |-> ((cycle - accepted_at[bank_op.snp_trk]) >= H2dRspApplyLatency));

    a_op_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active) op_valid[b] |-> busy[bank_op.snp_trk]);

    a_op_fields :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                     op_valid[b] |-> (bank_op == accepted_op[bank_op.snp_trk]));

    a_op_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active) op_valid[b] |-> (bank_of(bank_op.line) == b));

    a_op_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !link_active) (op_valid[b] && !op_ready[b]) |=>
                     (!link_active || (op_valid[b] && (bank_op == bank_op_q))));
  end

  // HANDSHAKES
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (rsp_valid && !rsp_ready) |=>
                   (!link_active || (rsp_valid && $stable(
      rsp
  ))));

  a_snp_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (snp_data_valid && !snp_data_ready) |=>
                   (!link_active || (snp_data_valid && $stable(
      snp_data
  ))));

endmodule

bind iny_snp iny_snp_chk u_snp_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .link_active          (csr.link_active),
    .h2d_req_valid        (h2d_req_valid),
    .h2d_req_ready        (h2d_req_ready),
    .h2d_req_opcode       (h2d_req_opcode),
    .h2d_req_uqid         (h2d_req_uqid),
    .h2d_req_addr         (h2d_req_addr),
    .h2d_req_credit_return(h2d_req_credit_return),
    .accept_legal         (accept_legal),
    .free_idx             (free_idx),
    .busy                 (busy),
    .retire               (retire),
    .op_valid             (snp.op_valid),
    .op_ready             (snp.op_ready),
    .op                   (snp.op),
    .result_valid         (snp.result_valid),
    .result               (snp.result),
    .rsp_valid            (d2h.rsp_valid),
    .rsp                  (d2h.rsp),
    .rsp_ready            (d2h.rsp_ready),
    .rsp_grant            (rsp_gnt),
    .rsp_pending          (rsp_pending),
    .older                (u_rsp_age.older),
    .snp_data_valid       (d2h.snp_data_valid),
    .snp_data             (d2h.snp_data),
    .snp_data_ready       (d2h.snp_data_ready)
);
