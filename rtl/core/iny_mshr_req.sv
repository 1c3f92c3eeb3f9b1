// D2H requests of one read-tracker bank, each held back while its tracker's last fill is still to be read.
module iny_mshr_req
  import iny_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,  // link down: requests not yet sent are discarded

    // allocation and retirement
    input logic                           alloc_valid,
    input rd_trk_t                        alloc_idx,
    input d2h_req_op_e                    alloc_opcode,
    input line_addr_t                     alloc_line,
    input logic                           retire_valid,
    input rd_trk_t                        retire_idx,
    input logic        [RdTrkPerBank-1:0] reads_fill,    // the install taken last reads the fill entry

    // fill buffer reads
    input logic    fill_rd_valid,
    input rd_trk_t fill_rd_idx,

    // D2H request
    output logic     req_valid,
    input  logic     req_ready,
    output d2h_req_t req
);

  localparam int unsigned NumTrk = RdTrkPerBank;

  typedef struct packed {
    d2h_req_op_e opcode;
    rd_trk_t     idx;
  } req_entry_t;

  // FILL ENTRY HOLD
  // A tracker retires at its install's S3, a few cycles before the data bank reads its fill
  // entry, and may be allocated again at once. Its new request waits until that read, so no H2D
  // Data for the new use can overwrite a line still to be installed. An install that reaches S3
  // after link-down reads nothing.
  logic [NumTrk-1:0] fill_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_owed_q <= '0;
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        if (retire_valid && (retire_idx == rd_trk_t'(i))) begin
          fill_owed_q[i] <= reads_fill[i] && !abort;
        end else if (fill_rd_valid && (fill_rd_idx == rd_trk_t'(i))) begin
          fill_owed_q[i] <= 1'b0;
        end
      end
    end
  end

  // D2H REQUEST QUEUE
  // An allocation goes straight to the output register when the queue is empty and the register
  // is free or drains this cycle, so allocation order is kept. Requests not yet sent at link-down
  // are discarded with their trackers.
  logic                              req_rst_n;
  req_entry_t                        req_push_entry;
  req_entry_t                        req_head;
  logic                              req_not_empty;
  logic                              req_push;
  logic                              req_bypass;
  logic                              req_load;
  logic                              req_queue_full;
  logic       [$clog2(NumTrk+1)-1:0] req_count;

  iny_fifo #(
      .Depth(NumTrk),
      .Width($bits(req_entry_t))
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (req_rst_n),
      .push     (req_push),
      .push_data(req_push_entry),
      .pop      (req_load),
      .head     (req_head),
      .not_empty(req_not_empty),
      .full     (req_queue_full),
      .count    (req_count)
  );

  assign req_rst_n = rst_n && !abort;
  assign req_push_entry = '{opcode: alloc_opcode, idx: alloc_idx};
  assign req_load = req_not_empty && !fill_owed_q[req_head.idx] && (!req_valid || req_ready);
  assign req_bypass = alloc_valid && !req_not_empty && !fill_owed_q[alloc_idx] && (!req_valid || req_ready);
  assign req_push = alloc_valid && !req_bypass;

  always_ff @(posedge clk) begin
    if (!req_rst_n) begin
      req_valid <= 1'b0;
    end else if (req_load || req_bypass) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  // REQUEST LINE
  // The line of a queued request is read from a register file copy of the CAM line, which avoids a
  // 64-way line multiplexer. The read data is valid the cycle after the load and is then held, so
  // the request stays stable while it waits.
  line_addr_t req_rf_line;
  line_addr_t req_line_hold;
  logic       req_line_fresh;

  iny_rf_1r1w #(
      .Depth(NumTrk),
      .Width(LineAddrW)
  ) u_req_line (
      .clk    (clk),
      .rd_en  (req_load),
      .rd_addr(req_head.idx),
      .rd_data(req_rf_line),
      .wr_en  (alloc_valid),
      .wr_addr(alloc_idx),
      .wr_data(alloc_line),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_line_fresh <= 1'b0;
    end else begin
      req_line_fresh <= req_load;
    end
  end

  always_ff @(posedge clk) begin
    if (req_bypass) begin
      req_line_hold <= alloc_line;
    end else if (req_line_fresh) begin
      req_line_hold <= req_rf_line;
    end
  end

  d2h_req_op_e req_opcode;
  cqid_t       req_cqid;

  always_ff @(posedge clk) begin
    if (req_load) begin
      req_opcode <= req_head.opcode;
      req_cqid   <= rd_cqid(bank_t'(Bank), req_head.idx);
    end else if (req_bypass) begin
      req_opcode <= alloc_opcode;
      req_cqid   <= rd_cqid(bank_t'(Bank), alloc_idx);
    end
  end

  assign req = '{opcode: req_opcode, cqid: req_cqid, line: req_line_fresh ? req_rf_line : req_line_hold};

endmodule
