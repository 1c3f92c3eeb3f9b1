// Count of the queue entries present at the last link-down, which are failed as they reach the head.
module iny_stale_count #(
    parameter int unsigned CountW = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              link_down,
    input  logic              push,
    input  logic              pop,
    input  logic [CountW-1:0] count,      // queue occupancy before this cycle's push and pop
    output logic              head_stale
);

  // Entries present at a link-down are always the oldest in the queue, so a count of stale entries
  // at the head stands in for a flag per entry.
  logic [CountW-1:0] stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (link_down) begin
      stale <= count + CountW'(push) - CountW'(pop);
    end else if (pop && (stale != '0)) begin
      stale <= stale - 1'b1;
    end
  end

  assign head_stale = (stale != '0);

endmodule
