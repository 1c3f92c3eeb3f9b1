// Round-robin merge of several error sources onto one registered error lane.
module iny_err_merge
  import iny_pkg::*;
#(
    parameter int unsigned Width = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [Width-1:0] err_valid,
    input  err_event_t             err_in   [Width],
    output logic       [Width-1:0] err_taken,
    output logic                   out_valid,
    output err_event_t             out_err
);

  err_event_t granted;

  iny_rr_arb #(
      .Width(Width)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(err_valid),
      .advance(1'b1),
      .grant  (err_taken)
  );

  always_comb begin
    granted = '0;
    for (int src = 0; src < Width; src++) begin
      if (err_taken[src]) granted = err_in[src];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= (err_taken != '0);
    end
  end

  always_ff @(posedge clk) begin
    out_err <= granted;
  end

endmodule
