// Round-robin arbiter, one grant per cycle, priority moves past the last grant.
module iny_rr_arb #(
    parameter int unsigned Width = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] request,
    input  logic             advance,  // the grant was taken
    output logic [Width-1:0] grant
);

  logic [Width-1:0] mask;
  logic [Width-1:0] masked_request;
  logic [Width-1:0] masked_grant;
  logic [Width-1:0] plain_grant;

  assign masked_request = request & mask;
  assign masked_grant = masked_request & ~(masked_request - 1'b1);
  assign plain_grant = request & ~(request - 1'b1);
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // Requests above the granted one keep priority next time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && (grant != '0)) begin
      mask <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
