// Read side of one AXI port: AR queue, line operations, reorder buffer and R.
module iny_axi_in_rd
  import iny_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ports_open,
    input  logic                     arvalid,
    output logic                     arready,
    input  axi_id_t                  arid,
    input  logic       [  AddrW-1:0] araddr,
    input  logic       [AxiLenW-1:0] arlen,
    input  logic       [        2:0] arsize,
    input  logic       [        1:0] arburst,
    output logic                     rvalid,
    input  logic                     rready,
    output axi_id_t                  rid,
    output line_data_t               rdata,
    output logic       [        1:0] rresp,
    output logic                     rlast,
    input  logic                     rdret_valid,
    input  rob_slot_t                rdret_slot,
    input  line_data_t               rdret_data,
    input  logic                     rdret_error,
    output logic                     issue_valid,
    output line_addr_t               issue_line,
    output rob_slot_t                issue_slot,
    input  logic                     issue_ready
);

  localparam int unsigned IssueDepth = 4;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OffsetW = 10;

  typedef struct packed {
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    logic [1:0]         kind;
  } issue_entry_t;

  typedef struct packed {
    axi_id_t            id;
    logic [OffsetW-1:0] offset;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    logic [1:0]         kind;
  } return_entry_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       last;
    line_data_t data;
  } beat_t;

  // AR ACCEPT
  issue_entry_t issue_push_entry;
  issue_entry_t issue_head;
  logic issue_not_empty;
  logic issue_full;
  logic issue_pop;
  return_entry_t return_push_entry;
  return_entry_t return_head;
  logic return_not_empty;
  logic return_full;
  logic return_pop;
  logic ar_fire;

  assign arready = ports_open && !issue_full && !return_full;
  assign ar_fire = arvalid && arready;

  assign issue_push_entry = '{addr: araddr, len: arlen, size: arsize, kind: arburst};
  assign return_push_entry = '{id: arid, offset: araddr[OffsetW-1:0], len: arlen, size: arsize, kind: arburst};

  iny_fifo #(
      .Depth(IssueDepth),
      .Width($bits(issue_entry_t))
  ) u_issue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(issue_push_entry),
      .pop      (issue_pop),
      .head     (issue_head),
      .not_empty(issue_not_empty),
      .full     (issue_full),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Sized for one single-line burst per reorder slot.
  iny_fifo #(
      .Depth(RobDepth),
      .Width($bits(return_entry_t))
  ) u_return_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(return_push_entry),
      .pop      (return_pop),
      .head     (return_head),
      .not_empty(return_not_empty),
      .full     (return_full),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // LINE WALKER
  burst_lines_t head_lines;
  logic [3:0] head_wrap_mask;
  logic walk_active;
  line_addr_t walk_line;
  line_addr_t walk_next_line;
  burst_lines_t walk_left;
  logic [3:0] walk_wrap_mask;
  logic walk_done;
  logic issue_take;
  logic [RobW:0] rob_used;
  rob_slot_t rob_alloc;

  iny_axi_burst_lines u_head_lines (
      .addr          (issue_head.addr[15:0]),
      .size          (issue_head.size),
      .len           (issue_head.len),
      .kind          (issue_head.kind),
      .lines         (head_lines),
      .wrap_line_mask(head_wrap_mask)
  );

  assign issue_valid = walk_active && (rob_used != (RobW + 1)'(RobDepth));
  assign issue_line  = walk_line;
  assign issue_slot  = rob_alloc;
  assign issue_take  = issue_valid && issue_ready;
  assign walk_done   = !walk_active || (issue_take && (walk_left == burst_lines_t'(1)));
  assign issue_pop   = walk_done && issue_not_empty;

  always_comb begin
    if (walk_wrap_mask != '0) begin
      walk_next_line = walk_line;
      walk_next_line[3:0] = (walk_line[3:0] & ~walk_wrap_mask) | ((walk_line[3:0] + 4'd1) & walk_wrap_mask);
    end else begin
      walk_next_line = walk_line + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
    end else if (walk_done) begin
      walk_active <= issue_not_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pop) begin
      walk_line <= issue_head.addr[AddrW-1:LineOffsetW];
      walk_left <= head_lines;
      walk_wrap_mask <= head_wrap_mask;
    end else if (issue_take) begin
      walk_line <= walk_next_line;
      walk_left <= walk_left - 1'b1;
    end
  end

  // REORDER BUFFER
  // A slot is taken when its line operation enters the output queue and freed in R order, so the
  // buffer is a ring. A burst longer than the ring still drains because slots return as R leaves.
  logic [RobDepth-1:0] rob_filled;
  logic [RobDepth-1:0] rob_error;
  rob_slot_t rob_head;
  logic rob_free;
  line_data_t rob_rdata;
  logic beat_step;

  iny_rf_1r1w #(
      .Depth(RobDepth),
      .Width(LineBits)
  ) u_rob_data (
      .clk    (clk),
      .rd_en  (beat_step),
      .rd_addr(rob_head),
      .rd_data(rob_rdata),
      .wr_en  (rdret_valid),
      .wr_addr(rdret_slot),
      .wr_data(rdret_data),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_filled <= '0;
      rob_error  <= '0;
      rob_head   <= '0;
      rob_alloc  <= '0;
      rob_used   <= '0;
    end else begin
      if (rdret_valid) begin
        rob_filled[rdret_slot] <= 1'b1;
        rob_error[rdret_slot]  <= rdret_error;
      end
      if (rob_free) begin
        rob_filled[rob_head] <= 1'b0;
        rob_head <= rob_head + 1'b1;
      end
      if (issue_take) rob_alloc <= rob_alloc + 1'b1;
      rob_used <= rob_used + (RobW + 1)'(issue_take) - (RobW + 1)'(rob_free);
    end
  end

  // BEAT WALKER
  logic beat_active;
  logic beat_line_last;
  logic beat_burst_last;
  logic beat_load;
  axi_id_t beat_id;
  logic [1:0] out_count;
  logic read_valid;
  logic read_last;
  axi_id_t read_id;
  logic [1:0] read_resp;

  assign beat_step  = beat_active && rob_filled[rob_head] && ((out_count + 2'(read_valid)) < 2'(OutDepth));
  assign beat_load  = return_not_empty && (!beat_active || (beat_step && beat_burst_last));
  assign return_pop = beat_load;
  assign rob_free   = beat_step && beat_line_last;

  iny_axi_burst u_beat (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (beat_load),
      .load_offset(return_head.offset),
      .load_size  (return_head.size),
      .load_len   (return_head.len),
      .load_kind  (return_head.kind),
      .step       (beat_step),
      .active     (beat_active),
      /* verilator lint_off PINCONNECTEMPTY */  // R lanes follow the address, no line bits needed
      .line_index (),
      /* verilator lint_on PINCONNECTEMPTY */
      .line_last  (beat_line_last),
      .burst_last (beat_burst_last),
      /* verilator lint_off PINCONNECTEMPTY */  // R needs no upper address
      .carry      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (beat_load) beat_id <= return_head.id;
  end

  // R OUTPUT
  // The reorder data arrives one cycle after the read, so a beat is started only while the output
  // queue has room for it and the beat already in flight.
  beat_t out_push;
  beat_t out_head;
  logic  out_not_empty;
  logic  out_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= beat_step;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_step) begin
      read_id   <= beat_id;
      read_last <= beat_burst_last;
      read_resp <= rob_error[rob_head] ? AXI_SLVERR : AXI_OKAY;
    end
  end

  assign out_push = '{id: read_id, resp: read_resp, last: read_last, data: rob_rdata};
  assign out_pop  = rvalid && rready;

  iny_fifo #(
      .Depth(OutDepth),
      .Width($bits(beat_t))
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid),
      .push_data(out_push),
      .pop      (out_pop),
      .head     (out_head),
      .not_empty(out_not_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // room is tracked with count
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (out_count)
  );

  assign rvalid = out_not_empty;
  assign rid = out_head.id;
  assign rresp = out_head.resp;
  assign rlast = out_head.last;
  assign rdata = out_head.data;

endmodule
