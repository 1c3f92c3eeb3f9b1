// Assertions for every iny_multi_push_fifo instance.
module iny_multi_push_fifo_chk #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Width  = 8,
    parameter int unsigned Pushes = 2,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [Pushes-1:0] push,
    input logic [ Width-1:0] push_data[Pushes],
    input logic              pop,
    input logic [ Width-1:0] head,
    input logic              not_empty,
    input logic [CountW-1:0] count
);

  // REFERENCE QUEUE
  logic [Width-1:0] model        [$];
  logic [Width-1:0] popped;
  logic             popped_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      popped_valid <= 1'b0;
    end else begin
      for (int port = 0; port < Pushes; port++) begin
        if (push[port]) model.push_back(push_data[port]);
      end
      popped_valid <= pop;
      if (pop && (model.size() != 0)) popped <= model.pop_front();
    end
  end

  // CAPACITY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) + $countones(push) - int'(pop) <= int'(Depth));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> not_empty || (push != '0));

  // The compare is constant when Depth fills the count width.
  /* verilator lint_off CMPCONST */
  a_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  /* verilator lint_on CMPCONST */

  // ORDER
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count) == model.size());

  a_head_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) not_empty |-> (head == model[0]));

  // A pop with nothing stored takes the lowest pushing port.
  logic [Width-1:0] first_push;

  always_comb begin
    first_push = '0;
    for (int port = Pushes - 1; port >= 0; port--) begin
      if (push[port]) first_push = push_data[port];
    end
  end

  a_pop_through :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !not_empty |=> popped_valid && (popped == $past(
      first_push
  )));

endmodule

bind iny_multi_push_fifo iny_multi_push_fifo_chk #(
    .Depth (Depth),
    .Width (Width),
    .Pushes(Pushes),
    .CountW(CountW)
) u_multi_push_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .not_empty(not_empty),
    .count    (count)
);
