// Assertions for iny_d2h_arb: link handshakes, lanes, credits and the pull bound.
module iny_d2h_arb_chk
  import iny_pkg::*;
#(
    parameter int unsigned CreditW = 8,
    parameter int unsigned BoundW  = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      link_active,
    input logic      [NumReqSrc-1:0] req_valid,
    input logic      [NumReqSrc-1:0] req_ready,
    input logic                      rsp_valid,
    input logic                      rsp_ready,
    input logic                      snp_data_valid,
    input logic                      snp_data_ready,
    input logic                      wr_data_valid,
    input logic                      wr_data_ready,
    input logic                      d2h_req0_valid,
    input logic                      d2h_req1_valid,
    input d2h_req_t                  req0,
    input d2h_req_t                  req1,
    input logic                      d2h_req_ready,
    input logic      [          1:0] d2h_req_credit_return,
    input logic                      d2h_rsp_valid,
    input d2h_rsp_t                  rsp,
    input logic                      d2h_rsp_ready,
    input logic                      d2h_rsp_credit_return,
    input logic                      d2h_data_valid,
    input d2h_data_t                 data,
    input logic                      d2h_data_ready,
    input logic                      d2h_data_credit_return,
    input logic      [  CreditW-1:0] req_credits,
    input logic      [  CreditW-1:0] rsp_credits,
    input logic      [  CreditW-1:0] data_credits,
    input logic      [   BoundW-1:0] snoop_streak,
    input logic      [   BoundW-1:0] snoop_bound
);

  // LINK-SIDE CREDIT COUNT
  // In the first inactive cycle a staged message is dropped with the credit it took, so the
  // counts agree again from the next cycle.
  // Credits the receiver has granted and not yet used by a transfer.
  logic [CreditW:0] req_granted;
  logic [CreditW:0] rsp_granted;
  logic [CreditW:0] data_granted;
  logic [      1:0] req_sent;

  assign req_sent = (d2h_req0_valid && d2h_req_ready) ? 2'(d2h_req0_valid) + 2'(d2h_req1_valid) : 2'd0;

  // The receiver's counts clear in the first cycle the link is inactive, and returns of that
  // cycle and later count.
  logic link_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) link_active_q <= 1'b0;
    else link_active_q <= link_active;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_granted  <= '0;
      rsp_granted  <= '0;
      data_granted <= '0;
    end else if (link_active_q && !link_active) begin
      req_granted  <= (CreditW + 1)'(d2h_req_credit_return);
      rsp_granted  <= (CreditW + 1)'(d2h_rsp_credit_return);
      data_granted <= (CreditW + 1)'(d2h_data_credit_return);
    end else begin
      req_granted <= req_granted + (CreditW + 1)'(d2h_req_credit_return) - (CreditW + 1)'(req_sent);
      rsp_granted  <= rsp_granted + (CreditW + 1)'(d2h_rsp_credit_return) -
          (CreditW + 1)'(d2h_rsp_valid && d2h_rsp_ready);
      data_granted <= data_granted + (CreditW + 1)'(d2h_data_credit_return) -
          (CreditW + 1)'(d2h_data_valid && d2h_data_ready);
    end
  end

  a_req_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n || (link_active_q && !link_active))
      (CreditW + 1)'(req_credits) + (CreditW + 1)'(d2h_req0_valid) + (CreditW + 1)'(d2h_req1_valid) == req_granted);

  a_rsp_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n || (link_active_q && !link_active))
      (CreditW + 1)'(rsp_credits) + (CreditW + 1)'(d2h_rsp_valid) == rsp_granted);

  a_data_credit_held :
  assert property (@(posedge clk) disable iff (!rst_n || (link_active_q && !link_active))
      (CreditW + 1)'(data_credits) + (CreditW + 1)'(d2h_data_valid) == data_granted);

  a_credit_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
      ((CreditW + 1)'(req_credits) + (CreditW + 1)'(d2h_req_credit_return) < (CreditW + 1)'(1 << CreditW)) &&
      (rsp_credits != '1 || !d2h_rsp_credit_return) && (data_credits != '1 || !d2h_data_credit_return));

  // OUTPUT HANDSHAKES
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_req0_valid && !d2h_req_ready && link_active |=>
      !link_active || d2h_req0_valid && $stable(
      d2h_req1_valid
  ) && $stable(
      req0
  ) && (!d2h_req1_valid || $stable(
      req1
  )));

  a_req_lane1_with_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_req1_valid |-> d2h_req0_valid);

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_rsp_valid && !d2h_rsp_ready && link_active |=>
      !link_active || d2h_rsp_valid && $stable(
      rsp
  ));

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) d2h_data_valid && !d2h_data_ready && link_active |=>
      !link_active || d2h_data_valid && $stable(
      data
  ));

  a_quiet_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |->
      !d2h_req0_valid && !d2h_rsp_valid && !d2h_data_valid);

  // SOURCE HANDSHAKES
  a_take_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((req_ready & ~req_valid) == '0) &&
      (!rsp_ready || rsp_valid) && (!snp_data_ready || snp_data_valid) && (!wr_data_ready || wr_data_valid));

  a_take_nothing_while_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |->
      (req_ready == '0) && !rsp_ready && !snp_data_ready && !wr_data_ready);

  a_req_two_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(req_ready) <= 2);

  a_one_data_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(snp_data_ready && wr_data_ready));

  a_pull_bound :
  assert property (@(posedge clk) disable iff (!rst_n) snp_data_ready && wr_data_valid |-> snoop_streak < snoop_bound);

endmodule

bind iny_d2h_arb iny_d2h_arb_chk #(
    .CreditW(CreditW),
    .BoundW (BoundW)
) u_d2h_arb_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .link_active           (link_active),
    .req_valid             (req_request),
    .req_ready             (req_taken),
    .rsp_valid             (rsp_offered),
    .rsp_ready             (rsp_take),
    .snp_data_valid        (snp_offered),
    .snp_data_ready        (snp_take),
    .wr_data_valid         (pull_offered),
    .wr_data_ready         (pull_take),
    .d2h_req0_valid        (d2h_req0_valid),
    .d2h_req1_valid        (d2h_req1_valid),
    .req0                  (req0),
    .req1                  (req1),
    .d2h_req_ready         (d2h_req_ready),
    .d2h_req_credit_return (d2h_req_credit_return),
    .d2h_rsp_valid         (d2h_rsp_valid),
    .rsp                   (rsp),
    .d2h_rsp_ready         (d2h_rsp_ready),
    .d2h_rsp_credit_return (d2h_rsp_credit_return),
    .d2h_data_valid        (d2h_data_valid),
    .data                  (data),
    .d2h_data_ready        (d2h_data_ready),
    .d2h_data_credit_return(d2h_data_credit_return),
    .req_credits           (req_credits),
    .rsp_credits           (rsp_credits),
    .data_credits          (data_credits),
    .snoop_streak          (snoop_streak),
    .snoop_bound           (snoop_bound)
);
