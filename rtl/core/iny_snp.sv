// Snoop trackers: H2D Req credits, snoop operations into the banks, responses and snoop data.
module iny_snp
  import iny_pkg::*;
#(
    parameter int unsigned RspTurnSends = 2  // fast D2H Rsp sends a ready waiting response lets pass
) (
    input logic                 clk,
    input logic                 rst_n,
          iny_snp_if.snp        snp,
          iny_linebuf_if.buffer snpbuf,
          iny_d2h_if.snp        d2h,
          iny_csr_if.unit       csr,
          iny_event_if.source   events,

    // H2D Req
    input  logic        h2d_req_valid,
    input  h2d_req_op_e h2d_req_opcode,
    input  uqid_t       h2d_req_uqid,
    input  line_addr_t  h2d_req_addr,
    output logic        h2d_req_ready,
    output logic        h2d_req_credit_return
);

  localparam int unsigned DelayStages = H2dRspApplyLatency - 1;
  localparam int unsigned CreditW = $clog2(NumSnpTrk + 1) + 1;
  localparam int unsigned OutDepth = 4;  // one read in flight plus two cycles to the first pop, and one spare
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BufW = LineBits + 1;

  typedef logic [NumSnpTrk-1:0] trk_vec_t;

  typedef struct packed {
    logic     valid;
    snp_trk_t snp_trk;
    bank_t    bank;
    logic     tag_half;  // tag-array half of the snoop's set
  } delay_t;

  typedef struct packed {
    snp_trk_t  snp_trk;
    d2h_data_t line;
  } out_line_t;

  typedef struct packed {
    h2d_req_op_e opcode;
    line_addr_t  line;
    uqid_t       uqid;
  } op_fields_t;

  if (H2dRspApplyLatency < 2) begin : g_bad_latency
    $error("iny_snp expects H2dRspApplyLatency of at least 2");
  end

  if ((RspTurnSends < 2) || (RspTurnSends > 8)) begin : g_bad_rsp_turn
    $error("iny_snp expects RspTurnSends from 2 to 8");
  end

  function automatic snp_trk_t onehot_index(trk_vec_t onehot);
    snp_trk_t index;
    index = '0;
    for (int i = 0; i < NumSnpTrk; i++) begin
      if (onehot[i]) index = index | snp_trk_t'(i);
    end
    return index;
  endfunction

  // TRACKER STATE
  trk_vec_t    busy;
  trk_vec_t    rsp_done;  // response taken by the D2H Rsp stage
  trk_vec_t    data_wait;  // array data owed on D2H Data
  trk_vec_t    has_data;  // array data in the buffer
  trk_vec_t    data_read;  // array data read towards D2H Data
  trk_vec_t    poison;
  uqid_t       uqid                                              [NumSnpTrk];
  d2h_rsp_op_e rsp_op                                            [NumSnpTrk];

  logic        link_active;
  logic        fifo_rst_n;
  trk_vec_t    free_vec;
  logic        free_any;
  snp_trk_t    free_idx;
  logic        accept;
  logic        accept_legal;
  trk_vec_t    retire;
  trk_vec_t    rsp_load;
  trk_vec_t    data_load;
  trk_vec_t    data_xfer;

  assign link_active = csr.link_active;
  assign fifo_rst_n  = rst_n && link_active;

  // ACCEPT
  always_comb begin
    free_vec = ~busy;
    free_any = (free_vec != '0);
    free_idx = '0;
    for (int i = NumSnpTrk - 1; i >= 0; i--) begin
      if (free_vec[i]) free_idx = snp_trk_t'(i);
    end
  end

  assign h2d_req_ready = link_active && free_any;
  assign accept = h2d_req_valid && h2d_req_ready;
  assign accept_legal = accept && (h2d_req_opcode inside {SNP_DATA, SNP_INV, SNP_CUR});

  always_ff @(posedge clk) begin
    if (accept_legal) uqid[free_idx] <= h2d_req_uqid;
  end

  // Every accepted H2D Req counts as a snoop in its own cycle, and an unknown opcode is also logged.
  assign events.snoop = accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.err_valid[ErrSrcSnp] <= 1'b0;
    end else begin
      events.err_valid[ErrSrcSnp] <= accept && !accept_legal;
    end
  end

  always_ff @(posedge clk) begin
    events.err[ErrSrcSnp] <= '{err_class: ERR_PROTOCOL, tag: h2d_req_uqid, line: h2d_req_addr};
  end

  // The snoop buffer always takes whole lines, so the byte enables are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  line_strb_t unused_byte_en;
  assign unused_byte_en = snpbuf.byte_en;
  /* verilator lint_on UNUSEDSIGNAL */

  // APPLY DELAY
  // A snoop reaches its bank queue no earlier than the H2D Rsp messages accepted with it are applied.
  delay_t delay[DelayStages];

  always_ff @(posedge clk) begin
    if (!fifo_rst_n) begin
      for (int s = 0; s < DelayStages; s++) delay[s] <= '0;
    end else begin
      delay[0] <= '{accept_legal, free_idx, bank_of(h2d_req_addr), set_of(h2d_req_addr)[0]};
      for (int s = 1; s < DelayStages; s++) delay[s] <= delay[s-1];
    end
  end

  // BANK QUEUES
  // The fields of a snoop are written at accept into a register file of its bank, indexed by the
  // tracker, and read when the snoop moves from the queue into the output register. A snoop that
  // arrives at an empty queue is read at once, which keeps the latency of a plain queue. The read
  // data is valid the cycle after the read and is then held, so the offer stays stable.
  op_fields_t accept_fields;
  bank_t      accept_bank;

  assign accept_fields = '{opcode: h2d_req_opcode, line: h2d_req_addr, uqid: h2d_req_uqid};
  assign accept_bank   = bank_of(h2d_req_addr);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic       arrive;
    snp_trk_t   queue_head;
    logic       queue_head_half;
    logic       queue_not_empty;
    logic       queue_push;
    logic       queue_pop;
    logic       pop;
    logic       load;
    logic       read;
    snp_trk_t   read_idx;
    logic       out_valid;
    snp_trk_t   out_idx;
    logic       fields_fresh;
    op_fields_t rf_fields;
    op_fields_t fields_hold;
    op_fields_t out_fields;

    assign arrive     = delay[DelayStages-1].valid && (delay[DelayStages-1].bank == bank_t'(b));
    assign pop        = snp.op_valid[b] && snp.op_ready[b];
    assign load       = !out_valid || pop;
    assign read       = load && (queue_not_empty || arrive);
    assign read_idx   = queue_not_empty ? queue_head : delay[DelayStages-1].snp_trk;
    assign queue_pop  = load && queue_not_empty;
    assign queue_push = arrive && !(load && !queue_not_empty);

    iny_fifo #(
        .Depth(NumSnpTrk),
        .Width(SnpTrkW + 1)
    ) u_queue (
        .clk      (clk),
        .rst_n    (fifo_rst_n),
        .push     (queue_push),
        .push_data({delay[DelayStages-1].tag_half, delay[DelayStages-1].snp_trk}),
        .pop      (queue_pop),
        .head     ({queue_head_half, queue_head}),
        .not_empty(queue_not_empty),
        // Each queue holds at most the snoop trackers, so it cannot overflow.
        /* verilator lint_off PINCONNECTEMPTY */
        .full     (),
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // A snoop is read no earlier than the cycle after its accept, so its fields are written.
    iny_rf_1r1w #(
        .Depth(NumSnpTrk),
        .Width($bits(op_fields_t))
    ) u_fields (
        .clk    (clk),
        .rd_en  (read),
        .rd_addr(read_idx),
        .rd_data(rf_fields),
        .wr_en  (accept_legal && (accept_bank == bank_t'(b))),
        .wr_addr(free_idx),
        .wr_data(accept_fields),
        .wr_mask('1)
    );

    always_ff @(posedge clk) begin
      if (!fifo_rst_n) begin
        out_valid    <= 1'b0;
        fields_fresh <= 1'b0;
      end else begin
        if (load) out_valid <= read;
        fields_fresh <= read;
      end
    end

    always_ff @(posedge clk) begin
      if (read) out_idx <= read_idx;
      if (fields_fresh) fields_hold <= rf_fields;
    end

    assign out_fields = fields_fresh ? rf_fields : fields_hold;
    assign snp.op_valid[b] = out_valid && link_active;
    // The bank keeps the half of a snoop it may see next cycle free of new tag writes, which bounds the snoop's
    // wait for the tag array. The announcement does not wait for this cycle's pop, to keep the bank's ready out of it.
    assign snp.next_valid[b] = (queue_not_empty || arrive) && link_active;
    assign snp.next_half[b] = queue_not_empty ? queue_head_half : delay[DelayStages-1].tag_half;
    assign snp.op[b] = '{out_idx, out_fields.opcode, out_fields.line, out_fields.uqid};
  end

  // RESPONSE OUTPUT
  // Fast responses go oldest first, by H2D Req accept. A waiting response goes when no fast one is ready, or on
  // its turn after RspTurnSends fast responses were sent while one was ready. Both classes are picked in parallel
  // and the class select comes after the matrix, so it adds one mux level. A pick that is not taken is held, so the
  // offer stays stable while older results arrive.
  localparam int unsigned TurnW = $clog2(RspTurnSends + 1);

  typedef enum int unsigned {
    PICK_FAST,
    PICK_WAIT,
    NumPicks
  } pick_e;

  trk_vec_t                                   alloc_vec;
  trk_vec_t                                   rsp_fast;  // ready fast responses
  trk_vec_t                                   rsp_wait;  // ready waiting responses
  logic     [NumPicks-1:0][NumSnpTrk-1:0]     rsp_request;
  logic     [NumPicks-1:0][NumSnpTrk-1:0]     class_gnt;
  trk_vec_t                                   rsp_gnt;
  logic                                       rsp_gnt_wait;
  trk_vec_t                                   rsp_hold;
  logic                                       rsp_hold_wait;
  logic                                       rsp_holding;
  logic                                       rsp_take;
  logic                                       fast_any;
  logic                                       pick_wait;
  logic     [                    TurnW-1:0]   turn_count;
  logic                                       turn;
  logic     [        $bits(d2h_rsp_op_e)-1:0] rsp_opcode;
  uqid_t                                      rsp_uqid;

  assign alloc_vec = accept_legal ? trk_vec_t'(1) << free_idx : '0;
  assign rsp_request[PICK_FAST] = rsp_fast;
  assign rsp_request[PICK_WAIT] = rsp_wait;
  assign rsp_take = d2h.rsp_valid && d2h.rsp_ready;
  assign rsp_load = rsp_take ? rsp_gnt : '0;

  iny_age_matrix #(
      .Width(NumSnpTrk),
      .Picks(NumPicks)
  ) u_rsp_age (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc  (alloc_vec),
      .request(rsp_request),
      .grant  (class_gnt)
  );

  // Class select
  assign fast_any = (rsp_fast != '0);
  assign pick_wait = turn || !fast_any;
  assign rsp_gnt = rsp_holding ? rsp_hold : (pick_wait ? class_gnt[PICK_WAIT] : class_gnt[PICK_FAST]);
  assign rsp_gnt_wait = rsp_holding ? rsp_hold_wait : pick_wait;

  always_ff @(posedge clk) begin
    if (!fifo_rst_n) begin
      rsp_holding   <= 1'b0;
      rsp_hold      <= '0;
      rsp_hold_wait <= 1'b0;
    end else begin
      rsp_holding   <= d2h.rsp_valid && !d2h.rsp_ready;
      rsp_hold      <= rsp_gnt;
      rsp_hold_wait <= rsp_gnt_wait;
    end
  end

  // Waiting turn
  // Only fast sends count, so the turn never costs a fast response a cycle in which D2H Rsp could not send.
  always_ff @(posedge clk) begin
    if (!fifo_rst_n) begin
      turn_count <= '0;
      turn       <= 1'b0;
    end else if (rsp_take && rsp_gnt_wait) begin
      turn_count <= '0;
      turn       <= 1'b0;
    end else if (rsp_take && (rsp_wait != '0) && !turn) begin
      turn_count <= turn_count + 1'b1;
      turn       <= (turn_count == TurnW'(RspTurnSends - 1));
    end
  end

  // One-hot select
  always_comb begin
    rsp_opcode = '0;
    rsp_uqid   = '0;
    for (int i = 0; i < NumSnpTrk; i++) begin
      if (rsp_gnt[i]) begin
        rsp_opcode = rsp_opcode | rsp_op[i];
        rsp_uqid   = rsp_uqid | uqid[i];
      end
    end
  end

  assign d2h.rsp.opcode = d2h_rsp_op_e'(rsp_opcode);
  assign d2h.rsp.uqid   = rsp_uqid;

  assign d2h.rsp_valid  = link_active && (fast_any || (rsp_wait != '0));

  // SNOOP DATA
  // Buffer writes from the data banks cannot wait, so a read goes only in a cycle without one.
  trk_vec_t                  data_ready;
  trk_vec_t                  data_gnt;
  logic                      room;
  logic                      read;
  snp_trk_t                  read_idx;
  logic                      rd_valid_q;
  snp_trk_t                  rd_idx_q;
  logic      [OutCountW-1:0] out_count;
  logic      [     BufW-1:0] buf_rd_data;
  out_line_t                 out_line;
  out_line_t                 out_head;
  logic                      out_not_empty;
  logic                      out_pop;
  logic                      buf_write;

  assign buf_write = snpbuf.valid && busy[snpbuf.idx];
  assign data_ready = data_wait & has_data & ~data_read;
  assign room = ((out_count + OutCountW'(rd_valid_q)) < OutCountW'(OutDepth));
  assign read = link_active && room && !snpbuf.valid && (data_ready != '0);
  assign read_idx = onehot_index(data_gnt);
  assign data_load = read ? data_gnt : '0;

  iny_rr_arb #(
      .Width(NumSnpTrk)
  ) u_data_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(data_ready),
      .advance(read),
      .grant  (data_gnt)
  );

  iny_sram_1p #(
      .Depth(NumSnpTrk),
      .Width(BufW)
  ) u_buffer (
      .clk  (clk),
      .ce   (buf_write || read),
      .we   (buf_write),
      .addr (buf_write ? snpbuf.idx : read_idx),
      .wdata({snpbuf.poison, snpbuf.data}),
      .rdata(buf_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!fifo_rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (read) rd_idx_q <= read_idx;
  end

  always_comb begin
    out_line.snp_trk      = rd_idx_q;
    out_line.line.uqid    = uqid[rd_idx_q];
    out_line.line.data    = buf_rd_data[LineBits-1:0];
    out_line.line.byte_en = '1;
    out_line.line.bogus   = 1'b0;
    out_line.line.poison  = buf_rd_data[LineBits] || poison[rd_idx_q];
  end

  assign out_pop = out_not_empty && d2h.snp_data_ready;

  iny_fifo #(
      .Depth(OutDepth),
      .Width($bits(out_line_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (rd_valid_q),
      .push_data(out_line),
      .pop      (out_pop),
      .head     (out_head),
      .not_empty(out_not_empty),
      // Reads are issued against out_count, so the queue never fills past its depth.
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (out_count)
  );

  assign d2h.snp_data_valid = out_not_empty && link_active;
  assign d2h.snp_data = out_head.line;

  always_comb begin
    data_xfer = '0;
    if (d2h.snp_data_valid && d2h.snp_data_ready) data_xfer[out_head.snp_trk] = 1'b1;
  end

  // TRACKER UPDATE
  // A tracker frees once its response and any array data have transferred.
  trk_vec_t result_in;
  trk_vec_t result_array;
  trk_vec_t result_poison;
  trk_vec_t result_waited;

  always_comb begin
    result_in     = '0;
    result_array  = '0;
    result_poison = '0;
    result_waited = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (snp.result_valid[b]) begin
        result_in[snp.result[b].snp_trk]     = 1'b1;
        result_array[snp.result[b].snp_trk]  = (snp.result[b].source == SNP_SRC_ARRAY);
        result_poison[snp.result[b].snp_trk] = snp.result[b].poison;
        result_waited[snp.result[b].snp_trk] = snp.result[b].waited;
      end
    end
    result_in = result_in & busy;
  end

  assign retire = busy & rsp_done & ~data_wait;

  always_ff @(posedge clk) begin
    if (!fifo_rst_n) begin
      busy        <= '0;
      rsp_fast    <= '0;
      rsp_wait    <= '0;
      rsp_done    <= '0;
      data_wait   <= '0;
      has_data    <= '0;
      data_read   <= '0;
      poison      <= '0;
    end else begin
      busy        <= (busy & ~retire) | (accept_legal ? trk_vec_t'(1) << free_idx : '0);
      rsp_fast    <= (rsp_fast & ~rsp_load) | (result_in & ~result_waited);
      rsp_wait    <= (rsp_wait & ~rsp_load) | (result_in & result_waited);
      rsp_done    <= (rsp_done & ~retire) | rsp_load;
      data_wait   <= (data_wait & ~data_xfer) | (result_in & result_array);
      has_data    <= (has_data & ~retire) | (buf_write ? trk_vec_t'(1) << snpbuf.idx : '0);
      data_read   <= (data_read & ~retire) | data_load;
      poison      <= (poison & ~result_in) | (result_in & result_poison);
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (snp.result_valid[b]) rsp_op[snp.result[b].snp_trk] <= snp.result[b].rsp;
    end
  end

  // CREDITS
  // The full depth returns one credit a cycle after the link becomes active, then one per freed
  // tracker and one per dropped H2D Req.
  logic               link_active_q;
  logic [CreditW-1:0] credit_pending;
  logic [CreditW-1:0] credit_add;

  assign credit_add = ((link_active && !link_active_q) ? CreditW'(NumSnpTrk) : '0) + CreditW'($countones(
      retire
  )) + CreditW'(accept && !accept_legal);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_active_q         <= 1'b0;
      credit_pending        <= '0;
      h2d_req_credit_return <= 1'b0;
    end else begin
      link_active_q <= link_active;
      if (!link_active) begin
        credit_pending        <= '0;
        h2d_req_credit_return <= 1'b0;
      end else begin
        credit_pending        <= credit_pending + credit_add - CreditW'(credit_pending != '0);
        h2d_req_credit_return <= (credit_pending != '0);
      end
    end
  end

endmodule
