// Messages of the output queue and the D2H Data stage until they transfer: pull count and data lost to recovery.
module iny_wb_unsent
  import iny_pkg::*;
#(
    parameter int unsigned OutDepth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic link_active,

    // output queue, pushed and popped with the data
    input logic       push,
    input logic       push_pull,  // pull data, not snoop data
    input logic       push_lost,  // counted if recovery discards it
    input logic       push_open,  // write pull, counted if its tracker retires with OKAY
    input wr_trk_t    push_trk,
    input line_addr_t push_line,
    input logic       pop,

    // D2H Data stage
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic wr_data_sent,

    // tracker retirement
    input logic [NumWrTrk-1:0] retire,
    input logic [NumWrTrk-1:0] retire_okay,

    // results
    output logic       pull_sent,   // a pull message transfers at the port
    output logic       lost_valid,
    output line_addr_t lost_line,
    input  logic       lost_take
);

  localparam int unsigned PtrW = (OutDepth > 1) ? $clog2(OutDepth) : 1;
  localparam int unsigned CountW = $clog2(OutDepth + 1);
  localparam int unsigned LostDepth = 8;  // one recovery discards at most OutDepth + 1
  localparam int unsigned LostCountW = $clog2(LostDepth + 1);

  typedef struct packed {
    logic       pull;
    logic       lost;
    logic       open;
    wr_trk_t    trk;
    line_addr_t line;
  } unsent_t;

  // A write pull stays open until its tracker retires, which gives the outcome of its B.
  function automatic unsent_t settle(unsent_t msg, logic [NumWrTrk-1:0] retiring,
                                     logic [NumWrTrk-1:0] okay);
    unsent_t result;
    result = msg;
    if (msg.open && retiring[msg.trk]) begin
      result.open = 1'b0;
      result.lost = okay[msg.trk];
    end
    return result;
  endfunction

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(OutDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // QUEUE RECORDS
  unsent_t               slots    [OutDepth];
  unsent_t               push_msg;
  unsent_t               head;
  logic    [  PtrW-1:0]  rd_ptr;
  logic    [  PtrW-1:0]  wr_ptr;
  logic    [CountW-1:0]  count;

  assign push_msg = '{push_pull, push_lost, push_open, push_trk, push_line};
  assign head = slots[rd_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= next_ptr(wr_ptr);
      if (pop) rd_ptr <= next_ptr(rd_ptr);
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < OutDepth; s++) begin
      slots[s] <= settle(slots[s], retire, retire_okay);
    end
    if (push) slots[wr_ptr] <= settle(push_msg, retire, retire_okay);
  end

  // STAGE RECORD
  // The stage is emptied in the first cycle the link is inactive, so the record goes with it.
  logic    stage_valid;
  unsent_t stage;
  logic    stage_take;

  assign stage_take = wr_data_valid && wr_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      stage_valid <= 1'b0;
    end else if (stage_take) begin
      stage_valid <= 1'b1;
    end else if (wr_data_sent) begin
      stage_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    stage <= settle(stage_take ? head : stage, retire, retire_okay);
  end

  // PULL COUNT
  assign pull_sent = wr_data_sent && stage_valid && stage.pull;

  // DISCARDED BY RECOVERY
  // The stage and the queue head can both be discarded in the first inactive cycle. Their lines
  // wait here for room in the error queue.
  logic       [           1:0] lost_push;
  line_addr_t                  lost_push_line[2];
  logic       [LostCountW-1:0] lost_count;

  assign lost_push[0] = stage_valid && !link_active && stage.lost;
  assign lost_push[1] = pop && !link_active && head.lost;
  assign lost_push_line[0] = stage.line;
  assign lost_push_line[1] = head.line;

  iny_multi_push_fifo #(
      .Depth (LostDepth),
      .Width (LineAddrW),
      .Pushes(2)
  ) u_lost (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lost_push),
      .push_data(lost_push_line),
      .pop      (lost_take),
      .head     (lost_line),
      .not_empty(lost_valid),
      .count    (lost_count)
  );

endmodule
