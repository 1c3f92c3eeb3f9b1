// Write-tracker request issue with CQID binding, data buffer and pull or snoop data towards D2H.
module iny_wb_issue
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_active,

    // request fields, read from the entry table and the CAM in the load cycle
    output logic        req_rd_valid,
    output wr_trk_t     req_rd_idx,
    input  d2h_req_op_e req_opcode,
    input  line_addr_t  req_line,

    // requests
    input  logic     [NumWrTrk-1:0] issue_ready,
    input  logic     [NumWrTrk-1:0] cancelled,
    input  logic     [NumBanks-1:0] snoop_valid,
    input  wr_trk_t                 snoop_idx  [NumBanks],
    output logic     [NumWrTrk-1:0] issue_take,
    output logic                    req_valid,
    output d2h_req_t                req,
    input  logic                    req_ready,

    // write CQIDs
    output logic                     bind_valid,
    output wr_cqid_t                 bind_cqid,
    output wr_trk_t                  bind_idx,
    input  logic     [          1:0] release_valid,
    input  wr_cqid_t                 release_cqid [2],
    output logic     [NumWrCqid-1:0] cqid_free,

    // buffer reads for snoops and pulls
    input  logic    [NumWrTrk-1:0] fwd_ready,
    input  logic    [NumWrTrk-1:0] pull_ready,
    input  uqid_t                  pull_uqid   [NumWrTrk],
    input  uqid_t                  fwd_uqid    [NumWrTrk],
    input  logic    [NumWrTrk-1:0] data_left,
    output logic    [NumWrTrk-1:0] fwd_take,
    output logic    [NumWrTrk-1:0] pull_take,
    output logic                   pull_commit,             // registered, with the index below
    output wr_trk_t                commit_idx,
    output logic                   issued_valid,            // registered: the request taken in the cycle before
    output wr_trk_t                issued_idx,

    // buffer writes from the data banks
    input logic       buf_wr_valid,
    input wr_trk_t    buf_wr_idx,
    input line_data_t buf_wr_data,
    input line_strb_t buf_wr_byte_en,
    input logic       buf_wr_poison,

    // D2H data
    output logic      wr_data_valid,
    output d2h_data_t wr_data,
    input  logic      wr_data_ready,
    input  logic      wr_data_sent,

    // messages until they transfer: pull count and data lost to recovery
    input  logic       [NumWrTrk-1:0] is_dirty,
    input  logic       [NumWrTrk-1:0] is_evict,
    input  logic       [NumWrTrk-1:0] retire,
    input  logic       [NumWrTrk-1:0] retire_okay,  // retiring with an OKAY completion
    input  line_addr_t                rd_line,      // line of commit_idx
    output logic                      pull_sent,
    output logic                      lost_valid,
    output line_addr_t                lost_line,
    input  logic                      lost_take
);

  localparam int unsigned BufW = 1 + LineBytes + LineBits;
  localparam int unsigned OutDepth = 4;  // one read in flight plus two cycles to the first pop, and one spare
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  function automatic wr_trk_t onehot_index(logic [NumWrTrk-1:0] onehot);
    wr_trk_t index;
    index = '0;
    for (int i = 0; i < NumWrTrk; i++) begin
      if (onehot[i]) index = index | wr_trk_t'(i);
    end
    return index;
  endfunction

  // CQID FREE VECTOR
  // The offered request carries the lowest free CQID that is not already on offer. Its bit clears
  // only when the scheduler takes the request, so a cancelled offer gives nothing back.
  logic     [NumWrCqid-1:0] cqid_pickable;
  logic                     cqid_any;
  wr_cqid_t                 cqid_pick;
  logic                     offer_valid;
  wr_cqid_t                 offer_cqid;
  logic                     take;

  always_comb begin
    cqid_pickable = cqid_free;
    if (offer_valid) cqid_pickable[offer_cqid] = 1'b0;
    cqid_any  = (cqid_pickable != '0);
    cqid_pick = '0;
    for (int c = NumWrCqid - 1; c >= 0; c--) begin
      if (cqid_pickable[c]) cqid_pick = wr_cqid_t'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqid_free <= '1;
    end else if (!link_active) begin
      cqid_free <= '1;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (release_valid[lane]) cqid_free[release_cqid[lane]] <= 1'b1;
      end
      if (take) cqid_free[offer_cqid] <= 1'b0;
    end
  end

  // REQUEST OFFER
  // A request is issued only when the D2H scheduler takes it, and the scheduler takes only with a
  // credit, so an offered evict can still be cancelled by a snoop. Valid drops in any cycle a snoop
  // names the offered tracker, and a cancelled offer is discarded. This breaks the stable-valid rule
  // on purpose, which is safe because the scheduler looks at valid only in the cycle it loads.
  logic    [NumWrTrk-1:0] offered;
  logic    [NumWrTrk-1:0] load_ready;
  logic    [NumWrTrk-1:0] issue_gnt;
  wr_trk_t                offer_idx;
  logic                   offer_live;
  logic                   offer_named;
  logic                   offer_load;
  wr_trk_t                issue_idx;

  assign offered    = offer_valid ? (NumWrTrk'(1) << offer_idx) : '0;
  assign load_ready = issue_ready & ~offered;
  assign offer_live = offer_valid && !cancelled[offer_idx];
  assign req_valid  = offer_live && !offer_named;
  assign offer_load = link_active && (!offer_live || req_ready) && (load_ready != '0) && cqid_any;
  assign issue_idx  = onehot_index(issue_gnt);
  assign take       = req_ready;
  assign issue_take = take ? offered : '0;
  assign bind_valid = take;
  assign bind_cqid  = offer_cqid;
  assign bind_idx   = offer_idx;

  always_comb begin
    offer_named = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_valid[b] && (snoop_idx[b] == offer_idx)) offer_named = 1'b1;
    end
  end

  iny_rr_arb #(
      .Width(NumWrTrk)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(load_ready),
      .advance(offer_load),
      .grant  (issue_gnt)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (!link_active) begin
      offer_valid <= 1'b0;
    end else if (offer_load) begin
      offer_valid <= 1'b1;
    end else if (!offer_live || req_ready) begin
      offer_valid <= 1'b0;
    end
  end

  // Opcode and line are read in the load cycle and held while the request is on offer. A tracker
  // being allocated is not ready, so the read never meets its write.
  assign req_rd_valid = offer_load;
  assign req_rd_idx   = issue_idx;

  always_ff @(posedge clk) begin
    if (offer_load) begin
      offer_idx  <= issue_idx;
      offer_cqid <= cqid_pick;
    end
  end

  always_comb begin
    req        = '0;
    req.opcode = req_opcode;
    req.cqid   = wr_cqid(offer_cqid);
    req.line   = req_line;
  end

  // READ SELECT
  // Snoop data goes first. The picks see registered state only. A pull whose tracker a snoop names
  // in S3 this cycle still reads the buffer but is not committed, and its arbiter does not advance.
  logic    [ NumWrTrk-1:0] fwd_gnt;
  logic    [ NumWrTrk-1:0] pull_gnt;
  logic    [ NumWrTrk-1:0] snoop_named;  // trackers a snoop names in S3 this cycle
  logic                    use_fwd;
  logic                    room;
  logic                    pick;
  logic                    fwd_read;
  logic                    pull_pick;
  logic                    pull_named;
  logic                    pull_read;
  logic                    read;
  wr_trk_t                 read_idx;
  uqid_t                   fwd_gnt_uqid;
  uqid_t                   pull_gnt_uqid;
  logic                    pull_gnt_left;
  logic    [OutCountW-1:0] out_count;
  logic                    rd_valid_q;
  logic                    rd_fwd_q;
  uqid_t                   rd_uqid_q;
  logic                    rd_bogus_q;

  always_comb begin
    snoop_named = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_valid[b]) snoop_named = snoop_named | (NumWrTrk'(1) << snoop_idx[b]);
    end
  end

  // The pull grant is one-hot, so masking it with the named trackers gives the take without
  // waiting for the reduction that decides whether the pick was named.
  assign use_fwd    = (fwd_ready != '0);
  assign room       = ((out_count + OutCountW'(rd_valid_q)) < OutCountW'(OutDepth));
  assign pick       = link_active && room && ((fwd_ready | pull_ready) != '0);
  assign fwd_read   = pick && use_fwd;
  assign pull_pick  = pick && !use_fwd;
  assign pull_named = ((pull_gnt & snoop_named) != '0);
  assign pull_read  = pull_pick && !pull_named;
  assign read       = fwd_read || pull_read;
  assign read_idx   = use_fwd ? onehot_index(fwd_gnt) : onehot_index(pull_gnt);
  assign fwd_take   = fwd_read ? fwd_gnt : '0;
  assign pull_take  = pull_pick ? (pull_gnt & ~snoop_named) : '0;

  iny_rr_arb #(
      .Width(NumWrTrk)
  ) u_fwd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(fwd_ready),
      .advance(fwd_read),
      .grant  (fwd_gnt)
  );

  iny_rr_arb #(
      .Width(NumWrTrk)
  ) u_pull_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(pull_ready),
      .advance(pull_read),
      .grant  (pull_gnt)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      pull_commit <= 1'b0;
    end else begin
      rd_valid_q  <= read;
      pull_commit <= pull_read;
    end
  end

  // The tracker fields are selected by the one-hot grants, which keeps them off the encoded index
  // that drives the buffer address pins.
  always_comb begin
    fwd_gnt_uqid  = '0;
    pull_gnt_uqid = '0;
    pull_gnt_left = 1'b0;
    for (int i = 0; i < NumWrTrk; i++) begin
      fwd_gnt_uqid  = fwd_gnt_uqid | (fwd_gnt[i] ? fwd_uqid[i] : '0);
      pull_gnt_uqid = pull_gnt_uqid | (pull_gnt[i] ? pull_uqid[i] : '0);
      pull_gnt_left = pull_gnt_left | (pull_gnt[i] && data_left[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      rd_fwd_q   <= use_fwd;
      rd_uqid_q  <= use_fwd ? fwd_gnt_uqid : pull_gnt_uqid;
      rd_bogus_q <= !use_fwd && pull_gnt_left;
    end
  end

  // Pull kinds for the record kept until the data transfers
  logic pull_gnt_dirty;
  logic pull_gnt_write;
  logic rd_lost_q;
  logic rd_open_q;

  always_comb begin
    pull_gnt_dirty = 1'b0;
    pull_gnt_write = 1'b0;
    for (int i = 0; i < NumWrTrk; i++) begin
      pull_gnt_dirty = pull_gnt_dirty | (pull_gnt[i] && is_dirty[i]);
      pull_gnt_write = pull_gnt_write | (pull_gnt[i] && !is_evict[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      rd_lost_q <= !use_fwd && pull_gnt_dirty && !pull_gnt_left;
      rd_open_q <= !use_fwd && pull_gnt_write;
    end
  end

  // CHANGES FOR THE BANKS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_valid <= 1'b0;
    end else begin
      issued_valid <= take && offer_valid;
    end
  end

  always_ff @(posedge clk) begin
    issued_idx <= offer_idx;
    commit_idx <= read_idx;
  end

  // DATA BUFFER
  logic [BufW-1:0] buf_rd_data;

  iny_rf_1r1w #(
      .Depth(NumWrTrk),
      .Width(BufW)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (pick),
      .rd_addr(read_idx),
      .rd_data(buf_rd_data),
      .wr_en  (buf_wr_valid),
      .wr_addr(buf_wr_idx),
      .wr_data({buf_wr_poison, buf_wr_byte_en, buf_wr_data}),
      .wr_mask({BufW{1'b1}})
  );

  // OUTPUT QUEUE
  d2h_data_t out_line;
  logic      out_not_empty;
  logic      out_pop;

  always_comb begin
    out_line.uqid    = rd_uqid_q;
    out_line.data    = buf_rd_data[LineBits-1:0];
    out_line.byte_en = rd_fwd_q ? '1 : buf_rd_data[LineBits+:LineBytes];
    out_line.bogus   = rd_bogus_q;
    out_line.poison  = buf_rd_data[BufW-1];
  end

  assign out_pop = out_not_empty && (wr_data_ready || !link_active);
  assign wr_data_valid = out_not_empty && link_active;

  iny_fifo #(
      .Depth(OutDepth),
      .Width($bits(d2h_data_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_valid_q),
      .push_data(out_line),
      .pop      (out_pop),
      .head     (wr_data),
      .not_empty(out_not_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (out_count)
  );

  // MESSAGES UNTIL THEY TRANSFER
  // DirtyEvict data with Bogus 0 is counted when recovery discards it, and so is write pull data
  // once its tracker has returned OKAY.
  iny_wb_unsent #(
      .OutDepth(OutDepth)
  ) u_unsent (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_active  (link_active),
      .push         (rd_valid_q),
      .push_pull    (!rd_fwd_q),
      .push_lost    (rd_lost_q),
      .push_open    (rd_open_q),
      .push_trk     (commit_idx),
      .push_line    (rd_line),
      .pop          (out_pop),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data_sent (wr_data_sent),
      .retire       (retire),
      .retire_okay  (retire_okay),
      .pull_sent    (pull_sent),
      .lost_valid   (lost_valid),
      .lost_line    (lost_line),
      .lost_take    (lost_take)
  );

endmodule
