// Flop FIFO that takes several pushes per cycle, lowest port first.
module iny_multi_push_fifo #(
    parameter  int unsigned Depth  = 4,
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Pushes = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [Pushes-1:0] push,
    input  logic [ Width-1:0] push_data[Pushes],
    input  logic              pop,
    output logic [ Width-1:0] head,
    output logic              not_empty,
    output logic [CountW-1:0] count
);

  // The slots are rounded up to a power of two, so the pointers wrap without a compare.
  localparam int unsigned Need = (Depth > Pushes) ? Depth : Pushes;
  localparam int unsigned PtrW = (Need > 2) ? $clog2(Need) : 1;
  localparam int unsigned Slots = 1 << PtrW;
  localparam int unsigned PushCountW = $clog2(Pushes + 1);

  logic [     Width-1:0] slots      [ Slots];
  logic [      PtrW-1:0] rd_ptr;
  logic [      PtrW-1:0] wr_ptr;
  logic [      PtrW-1:0] push_ptr   [Pushes];
  logic [PushCountW-1:0] push_count;

  // WRITE POSITIONS
  always_comb begin
    push_count = '0;
    for (int port = 0; port < Pushes; port++) begin
      push_ptr[port] = wr_ptr + PtrW'(push_count);
      push_count = push_count + PushCountW'(push[port]);
    end
  end

  // POINTERS
  // A pop with nothing stored takes the lowest pushing port of the cycle, which is written and
  // passed over in the same edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrW'(push_count);
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      count <= count + CountW'(push_count) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    for (int port = 0; port < Pushes; port++) begin
      if (push[port]) slots[push_ptr[port]] <= push_data[port];
    end
  end

  assign head      = slots[rd_ptr];
  assign not_empty = (count != '0);

endmodule
