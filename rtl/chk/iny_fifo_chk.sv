// Assertions for every iny_fifo instance.
module iny_fifo_chk #(
    parameter int unsigned Depth = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic              full,
    input logic [CountW-1:0] count
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));

  // The compare is constant when Depth fills the count width.
  /* verilator lint_off CMPCONST */
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  /* verilator lint_on CMPCONST */

endmodule

bind iny_fifo iny_fifo_chk #(
    .Depth (Depth),
    .CountW(CountW)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .count(count)
);
