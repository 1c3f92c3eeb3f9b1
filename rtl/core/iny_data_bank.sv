// One data-array bank: in-order op queue, SECDED array pipeline and output queue.
module iny_data_bank
  import iny_pkg::*;
#(
    parameter int unsigned IdxW = RobW
) (
    input logic clk,
    input logic rst_n,

    // data ops from the tag bank
    input  logic     op_valid,
    input  data_op_t op,
    output logic     op_credit,

    // port write-buffer reads, granted per port by iny_data
    output logic       wbuf_req,
    output port_t      wbuf_port,
    output wbuf_idx_t  wbuf_idx,
    input  logic       wbuf_gnt,
    input  line_data_t wbuf_rd_data[NumPorts],
    input  line_strb_t wbuf_rd_strb[NumPorts],

    // port write-buffer releases
    output logic      free_req,
    output port_t     free_port,
    output wbuf_idx_t free_idx,
    input  logic      free_gnt,

    // fill buffer reads
    output logic       fill_rd_valid,
    output rd_trk_t    fill_rd_idx,
    input  line_data_t fill_rd_data,

    // output line towards the return network
    output logic                  out_port_valid,
    output logic                  out_wt_valid,
    output logic                  out_snp_valid,
    output port_t                 out_port,
    output logic       [IdxW-1:0] out_idx,
    output line_data_t            out_data,
    output line_strb_t            out_byte_en,
    output logic                  out_error,
    output logic                  out_poison,
    input  logic                  out_pop,

    // ECC events
    output logic       ecc_corrected,
    output logic       ecc_error,
    output line_addr_t ecc_line,

    // ECC injection, offered at the merge stage and applied at the array write
    output logic                        inject_ready,
    output logic [       SetW+WayW-1:0] inject_addr,
    input  logic                        inject,
    input  logic [LineBits+EccBits-1:0] inject_flip
);

  localparam int unsigned WordsPerLine = LineBits / 64;
  localparam int unsigned ArrayW = LineBits + EccBits;
  localparam int unsigned ArrayDepth = SetsPerBank * NumWays;
  localparam int unsigned ArrayAddrW = SetW + WayW;
  localparam int unsigned OutDepth = 4;  // covers the three cycles from issue to the first pop
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [1:0] {
    DEST_NONE,
    DEST_PORT,
    DEST_WRITE_TRACKER,
    DEST_SNOOP
  } dest_e;

  typedef struct packed {
    dest_e                 dest;
    port_t                 port;
    logic [IdxW-1:0]       idx;
    logic                  reads_array;
    logic                  fetch_wbuf;
    logic                  fetch_fill;
    logic                  mask_all;      // write data covers the whole line
    logic                  strobe_bytes;  // output byte enables are the write strobes
    logic                  writes_array;
    logic                  force_error;
    logic                  fill_poison;
    logic [ArrayAddrW-1:0] addr;
    line_addr_t            line;
  } stage_t;

  typedef struct packed {
    dest_e           dest;
    port_t           port;
    logic [IdxW-1:0] idx;
    line_data_t      data;
    line_strb_t      byte_en;
    logic            error;
    logic            poison;
  } out_line_t;

  // A write of a whole line needs no array read.
  function automatic logic reads_array(dop_kind_e kind, logic full);
    return (kind inside {DOP_READ_PORT, DOP_VICTIM, DOP_SNOOP}) || ((kind == DOP_WRITE_PORT) && !full);
  endfunction

  // The pipeline has no back-pressure after issue, so the fetches must land in the merge stage.
  if (WbufReadLatency != 2 || FillReadLatency != 2) begin : g_bad_latency
    $error("iny_data_bank expects WbufReadLatency and FillReadLatency of 2");
  end

  if (ArrayW != StoredLineBits) begin : g_bad_stored_width
    $error("iny_data_bank expects the injection bit numbering to cover the stored line");
  end

  // OP QUEUE
  // The head sits in a register in front of the queue, so the next head is known a cycle ahead
  // and the array request can be registered. An op arriving at an empty queue goes straight to
  // the head register, which keeps the latency of a plain queue.
  data_op_t queue_head;
  logic     queue_not_empty;
  logic     queue_push;
  logic     queue_pop;
  data_op_t head;
  logic     head_valid;
  logic     head_load;
  logic     head_bypass;
  data_op_t next_head;
  logic     next_head_valid;
  logic     issue;

  assign head_load   = !head_valid || issue;
  assign head_bypass = head_load && !queue_not_empty && op_valid;
  assign queue_push  = op_valid && !head_bypass;
  assign queue_pop   = head_load && queue_not_empty;

  // The head register takes one of the credited ops, so the queue holds one fewer.
  iny_fifo #(
      .Depth(DataQueueDepth - 1),
      .Width($bits(data_op_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(op),
      .pop      (queue_pop),
      .head     (queue_head),
      .not_empty(queue_not_empty),
      // The tag bank credits bound the occupancy, so full and count stay open.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    next_head = head;
    next_head_valid = head_valid;
    if (head_load) begin
      next_head = queue_not_empty ? queue_head : op;
      next_head_valid = queue_not_empty || op_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= next_head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) head <= next_head;
  end

  assign op_credit = issue;

  // OP DECODE
  stage_t head_ctl;

  always_comb begin
    head_ctl             = '0;
    head_ctl.reads_array = reads_array(head.kind, head.full);
    head_ctl.port        = head.port;
    head_ctl.addr        = {head.set, head.way};
    head_ctl.line        = head.line;
    head_ctl.idx         = IdxW'(head.rob_slot);
    case (head.kind)
      DOP_READ_PORT: begin
        head_ctl.dest = DEST_PORT;
      end
      DOP_WRITE_PORT: begin
        head_ctl.fetch_wbuf   = 1'b1;
        head_ctl.mask_all     = head.full;
        head_ctl.writes_array = 1'b1;
      end
      DOP_INSTALL: begin
        head_ctl.dest         = head.forward ? DEST_PORT : DEST_NONE;
        head_ctl.fetch_fill   = !(head.merge && head.full);
        head_ctl.fetch_wbuf   = head.merge;
        head_ctl.mask_all     = head.full;
        head_ctl.writes_array = head.write_array;
        head_ctl.force_error  = head.error;
        head_ctl.fill_poison  = head.poison && !(head.merge && head.full);
      end
      DOP_VICTIM: begin
        head_ctl.dest = DEST_WRITE_TRACKER;
        head_ctl.idx  = IdxW'(head.wr_trk);
      end
      DOP_SNOOP: begin
        head_ctl.dest = DEST_SNOOP;
        head_ctl.idx  = IdxW'(head.snp_trk);
      end
      DOP_COPY_WRITE: begin
        head_ctl.dest         = DEST_WRITE_TRACKER;
        head_ctl.idx          = IdxW'(head.wr_trk);
        head_ctl.fetch_wbuf   = 1'b1;
        head_ctl.strobe_bytes = 1'b1;
      end
      DOP_ERROR_PORT: begin
        head_ctl.dest        = DEST_PORT;
        head_ctl.force_error = 1'b1;
      end
      DOP_RELEASE: begin
        head_ctl.dest = DEST_NONE;
      end
    endcase
  end

  // ISSUE
  logic                   decode_valid;
  stage_t                 decode_ctl;
  logic                   merge_valid;
  stage_t                 merge_ctl;
  logic                   write_valid;
  logic   [   ArrayW-1:0] write_word;
  logic   [OutCountW-1:0] out_reserved;
  logic                   raw_hazard;
  logic                   out_room;
  logic                   issue_ok;
  logic                   head_free;
  logic                   array_read;

  // A read must not pass a write to the same word that is still in the pipeline.
  assign raw_hazard = (decode_valid && decode_ctl.writes_array && (decode_ctl.addr == head_ctl.addr)) ||
      (merge_valid && merge_ctl.writes_array && (merge_ctl.addr == head_ctl.addr));

  assign out_room = (out_reserved < OutCountW'(OutDepth));
  assign head_free = (head.kind == DOP_RELEASE);

  // The write stage owns the single array port in its cycle, so reads wait for it.
  assign issue_ok = head_valid && !(head_ctl.reads_array && (write_valid || raw_hazard)) &&
      !((head_ctl.dest != DEST_NONE) && !out_room);
  assign issue = issue_ok && (!head_ctl.fetch_wbuf || wbuf_gnt) && (!head_free || free_gnt);
  assign array_read = issue && head_ctl.reads_array;

  assign wbuf_req = issue_ok && head_ctl.fetch_wbuf;
  assign wbuf_port = head.port;
  assign wbuf_idx = head.wbuf_idx;
  assign free_req = issue_ok && head_free;
  assign free_port = head.port;
  assign free_idx = head.wbuf_idx;
  assign fill_rd_valid = issue && head_ctl.fetch_fill;
  assign fill_rd_idx = head.rd_trk;

  // DATA ARRAY
  // The request for the next cycle is registered inside the wrapper, one copy per macro row. A
  // write is known from the merge stage. Otherwise the next head is read whenever it reads the
  // array, whether or not it issues, and a read that does not issue is repeated while the head
  // waits. Only reads that issue reach the decode stage.
  logic                  request_write;
  logic                  request_read;
  logic [ArrayAddrW-1:0] request_addr;
  logic [    ArrayW-1:0] array_rdata;
  logic [    ArrayW-1:0] array_wdata;

  assign request_write = merge_valid && merge_ctl.writes_array;
  assign request_read  = next_head_valid && reads_array(next_head.kind, next_head.full);
  assign request_addr  = request_write ? merge_ctl.addr : {next_head.set, next_head.way};

  iny_sram_1p_reg #(
      .Depth(ArrayDepth),
      .Width(ArrayW)
  ) u_array (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_ce  (request_write || request_read),
      .req_we  (request_write),
      .req_addr(request_addr),
      .wdata   (array_wdata),
      .rdata   (array_rdata)
  );

  // DECODE STAGE
  line_data_t                    decoded_data;
  logic       [WordsPerLine-1:0] word_single;
  logic       [WordsPerLine-1:0] word_double;
  logic       [WordsPerLine-1:0] word_poison;

  for (genvar word = 0; word < WordsPerLine; word++) begin : g_decode
    iny_secded_dec u_dec (
        .data    (array_rdata[word*64+:64]),
        .check   (array_rdata[LineBits+word*8+:8]),
        .data_out(decoded_data[word*64+:64]),
        .single  (word_single[word]),
        .double  (word_double[word]),
        .poison  (word_poison[word])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
      merge_valid  <= 1'b0;
    end else begin
      decode_valid <= issue && (head.kind != DOP_RELEASE);
      merge_valid  <= decode_valid;
    end
  end

  line_data_t merge_array_data;
  logic       merge_single;
  logic       merge_double;
  logic       merge_stored_poison;

  always_ff @(posedge clk) begin
    if (issue) decode_ctl <= head_ctl;
    if (decode_valid) begin
      merge_ctl           <= decode_ctl;
      merge_array_data    <= decoded_data;
      merge_single        <= |word_single;
      merge_double        <= |word_double;
      merge_stored_poison <= |word_poison;
    end
  end

  // MERGE STAGE
  line_data_t               merge_base;
  line_data_t               merge_wbuf_data;
  line_strb_t               merge_wbuf_strb;
  line_data_t               merge_mask;
  line_data_t               merge_data;
  logic                     merge_poison;
  logic                     array_poison;
  logic       [EccBits-1:0] merge_check;

  assign merge_wbuf_data = wbuf_rd_data[merge_ctl.port];
  assign merge_wbuf_strb = wbuf_rd_strb[merge_ctl.port];
  assign array_poison = merge_double || merge_stored_poison;

  always_comb begin
    merge_base = '0;
    if (merge_ctl.fetch_fill) begin
      merge_base = fill_rd_data;
    end else if (merge_ctl.reads_array) begin
      merge_base = merge_array_data;
    end

    merge_mask = '0;
    if (merge_ctl.fetch_wbuf) begin
      for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
        merge_mask[byte_index*8+:8] = {8{merge_wbuf_strb[byte_index] || merge_ctl.mask_all}};
      end
    end

    merge_data   = (merge_base & ~merge_mask) | (merge_wbuf_data & merge_mask);
    merge_poison = (merge_ctl.reads_array && array_poison) || merge_ctl.fill_poison;
  end

  // A poisoned line is stored with the poison signature in every word, so it reads back poisoned
  // after a partial write or an install.
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_encode
    iny_secded_enc u_enc (
        .data  (merge_data[word*64+:64]),
        .poison(merge_poison),
        .check (merge_check[word*8+:8])
    );
  end

  // WRITE STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= request_write;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      write_word <= {merge_check, merge_data};
    end
  end

  // The flip is applied behind the write register to keep it off the encoder path. The mask
  // is held by iny_data for the cycle after the grant.
  logic write_inject;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_inject <= 1'b0;
    end else begin
      write_inject <= inject;
    end
  end

  assign inject_ready = merge_valid && merge_ctl.writes_array;
  assign inject_addr = merge_ctl.addr;
  assign array_wdata = write_inject ? (write_word ^ inject_flip) : write_word;

  // ECC EVENTS
  // A line stored poisoned counts in neither class, even when a word of it also shows an error.
  assign ecc_corrected = merge_valid && merge_ctl.reads_array && merge_single && !merge_double && !merge_stored_poison;
  assign ecc_error = merge_valid && merge_ctl.reads_array && merge_double && !merge_stored_poison;
  assign ecc_line = merge_ctl.line;

  // OUTPUT QUEUE
  out_line_t out_push_line;
  out_line_t out_head;
  logic      out_push;
  logic      out_valid;

  assign out_push = merge_valid && (merge_ctl.dest != DEST_NONE);

  always_comb begin
    out_push_line.dest = merge_ctl.dest;
    out_push_line.port = merge_ctl.port;
    out_push_line.idx = merge_ctl.idx;
    out_push_line.data = merge_data;
    out_push_line.byte_en = merge_ctl.strobe_bytes ? merge_wbuf_strb : '1;
    out_push_line.poison = merge_poison;
    out_push_line.error = merge_ctl.force_error || merge_poison;
  end

  iny_fifo #(
      .Depth(OutDepth),
      .Width($bits(out_line_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_push_line),
      .pop      (out_pop),
      .head     (out_head),
      .not_empty(out_valid),
      // out_reserved bounds the occupancy, so full and count stay open.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every op with an output holds a slot from issue until its line is popped.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_reserved <= '0;
    end else begin
      out_reserved <= out_reserved + OutCountW'(issue && (head_ctl.dest != DEST_NONE)) - OutCountW'(out_pop);
    end
  end

  assign out_port_valid = out_valid && (out_head.dest == DEST_PORT);
  assign out_wt_valid = out_valid && (out_head.dest == DEST_WRITE_TRACKER);
  assign out_snp_valid = out_valid && (out_head.dest == DEST_SNOOP);
  assign out_port = out_head.port;
  assign out_idx = out_head.idx;
  assign out_data = out_head.data;
  assign out_byte_en = out_head.byte_en;
  assign out_error = out_head.error;
  assign out_poison = out_head.poison;

endmodule
