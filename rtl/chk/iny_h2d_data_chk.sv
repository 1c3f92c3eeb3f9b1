// Assertions for the H2D Data buffer, credits and apply latency.
module iny_h2d_data_chk
  import iny_pkg::*;
#(
    parameter int unsigned DataCreditW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic link_active,
    input logic link_active_q,

    input logic                   h2d_data_valid,
    input logic                   h2d_data_ready,
    input logic                   h2d_data_credit_return,
    input logic                   check_valid,
    input logic                   apply_valid,
    input logic                   data_forward,
    input logic                   data_drop,
    input logic [DataCreditW-1:0] credit_pending
);

  // HOST CREDIT MODEL
  int data_host_credits;
  int data_total;

  assign data_total = data_host_credits + int'(h2d_data_credit_return) + int'(credit_pending) +
      int'(check_valid) + int'(apply_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      data_host_credits <= 0;
    end else begin
      data_host_credits <= data_host_credits + int'(h2d_data_credit_return) - int'(h2d_data_valid && h2d_data_ready);
    end
  end

  a_data_ready_on_link :
  assert property (@(posedge clk) disable iff (!rst_n) h2d_data_ready == link_active);

  a_data_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (h2d_data_valid && h2d_data_ready) |-> (data_host_credits > 0));

  a_data_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) data_total <= int'(H2dDataDepth));

  a_data_credit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_active && link_active_q |-> data_total == int'(H2dDataDepth));

  a_data_no_credit_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active_q |-> !h2d_data_credit_return);

  // APPLY LATENCY
  a_data_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      (h2d_data_valid && h2d_data_ready) |-> ##2 apply_valid && (!link_active || (data_forward ^ data_drop)));

  a_data_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !link_active |-> !data_forward && !data_drop);

  a_data_out_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) (data_forward || data_drop) |-> apply_valid);

endmodule

bind iny_h2d_data iny_h2d_data_chk #(
    .DataCreditW(DataCreditW)
) u_h2d_data_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .link_active           (link_active),
    .link_active_q         (link_active_q),
    .h2d_data_valid        (h2d_data_valid),
    .h2d_data_ready        (h2d_data_ready),
    .h2d_data_credit_return(h2d_data_credit_return),
    .check_valid           (check_valid),
    .apply_valid           (apply_valid),
    .data_forward          (data_forward),
    .data_drop             (data_drop),
    .credit_pending        (credit_pending)
);
