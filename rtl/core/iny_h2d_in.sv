// H2D Rsp and Data input: credits, CQID demultiplex, legality and fixed-latency delivery.
module iny_h2d_in
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    iny_h2d_rt_if.h2d    h2d_rt,
    iny_h2d_wt_if.h2d    h2d_wt,
    iny_h2d_maint_if.h2d h2d_maint,
    iny_csr_if.unit      csr,
    iny_event_if.source  events,

    input  logic              h2d_rsp0_valid,
    input  h2d_rsp_op_e       h2d_rsp0_opcode,
    input  cqid_t             h2d_rsp0_cqid,
    input  go_state_e         h2d_rsp0_go_state,
    input  uqid_t             h2d_rsp0_uqid,
    input  logic              h2d_rsp1_valid,
    input  h2d_rsp_op_e       h2d_rsp1_opcode,
    input  cqid_t             h2d_rsp1_cqid,
    input  go_state_e         h2d_rsp1_go_state,
    input  uqid_t             h2d_rsp1_uqid,
    output logic              h2d_rsp_ready,
    output logic        [1:0] h2d_rsp_credit_return,

    input  logic       h2d_data_valid,
    input  cqid_t      h2d_data_cqid,
    input  line_data_t h2d_data_data,
    input  logic       h2d_data_poison,
    output logic       h2d_data_ready,
    output logic       h2d_data_credit_return
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumErrInputs = NumLanes + 1;  // both Rsp lanes and Data
  localparam int unsigned ErrQueueDepth = 4;
  localparam int unsigned RdFlatW = $clog2(NumRdTrk);
  localparam int unsigned RspCreditW = $clog2(H2dRspDepth + 1);
  localparam int unsigned DataCreditW = $clog2(H2dDataDepth + 1);
  localparam int unsigned LookupCountW = $clog2(NumErrInputs * ErrQueueDepth + 2);

  // A dropped message reaches the line-copy read at most this many cycles after its check: apply,
  // queue, a full queue ahead of it in round robin with the others, and the pick.
  localparam int unsigned LookupWaitMax = 3 + NumErrInputs * ErrQueueDepth;
  if (LookupWaitMax > RtLineLookupWindow) begin : g_bad_window
    $error("iny_h2d_in line lookups can outlast RtLineLookupWindow");
  end

  typedef enum logic [2:0] {
    DEST_NONE,
    DEST_RD,
    DEST_WR,
    DEST_CLF,
    DEST_CACHE_FLUSHED
  } dest_e;

  typedef logic [RdFlatW-1:0] rd_flat_t;

  // CQID DECODE
  function automatic dest_e dest_of(cqid_t cqid);
    if ((cqid < cqid_t'(CqidWrBase)) && ({2'b00, cqid[5:0]} < 8'(RdTrkPerBank))) return DEST_RD;
    if ((cqid >= cqid_t'(CqidWrBase)) && (cqid < cqid_t'(CqidWrBase + NumWrCqid))) return DEST_WR;
    if ((cqid >= cqid_t'(CqidClfBase)) && (cqid < cqid_t'(CqidClfBase + NumClfTrk))) return DEST_CLF;
    if (cqid == cqid_t'(CqidCacheFlushed)) return DEST_CACHE_FLUSHED;
    return DEST_NONE;
  endfunction

  function automatic rd_flat_t rd_flat_of(bank_t bank, rd_trk_t idx);
    return rd_flat_t'(bank * RdTrkPerBank) + rd_flat_t'(idx);
  endfunction

  function automatic logic go_state_allowed(go_state_e state, logic shared, logic owning);
    if (state == GO_ERR) return 1'b1;
    if (owning) return (state == GO_M) || (state == GO_E);
    if (shared) return (state == GO_S) || (state == GO_I);
    return (state == GO_M) || (state == GO_E) || (state == GO_S) || (state == GO_I);
  endfunction

  // ACCEPT
  logic link_active_now;
  logic link_active_q;
  logic link_rise;

  assign link_active_now = csr.link_active;
  assign h2d_rsp_ready   = link_active_now;
  assign h2d_data_ready  = link_active_now;
  assign link_rise       = link_active_now && !link_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= link_active_now;
    end
  end

  logic     [NumLanes-1:0] rsp_accept;
  h2d_rsp_t                rsp_in     [NumLanes];

  assign rsp_accept[0] = h2d_rsp0_valid && h2d_rsp_ready;
  assign rsp_accept[1] = h2d_rsp1_valid && h2d_rsp_ready;
  assign rsp_in[0] = '{
          opcode: h2d_rsp0_opcode,
          cqid: h2d_rsp0_cqid,
          go_state: h2d_rsp0_go_state,
          uqid: h2d_rsp0_uqid
      };
  assign rsp_in[1] = '{
          opcode: h2d_rsp1_opcode,
          cqid: h2d_rsp1_cqid,
          go_state: h2d_rsp1_go_state,
          uqid: h2d_rsp1_uqid
      };

  // WRITE CQID TABLE
  // Bindings are written when the D2H scheduler takes a write-class request, so no legal answer can
  // meet its own binding in the check stage.
  logic    [NumWrCqid-1:0] wr_bound;
  wr_trk_t                 wr_entry [NumWrCqid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_bound <= '0;
    end else if (!link_active_now) begin
      wr_bound <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (h2d_wt.release_valid[lane]) wr_bound[h2d_wt.release_cqid[lane]] <= 1'b0;
      end
      if (h2d_wt.bind_valid) wr_bound[h2d_wt.bind_cqid] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (h2d_wt.bind_valid) wr_entry[h2d_wt.bind_cqid] <= h2d_wt.bind_idx;
  end

  // RSP CHECK STAGE
  logic       [NumLanes-1:0] check_valid;
  h2d_rsp_t                  check_rsp                                                  [NumLanes];
  dest_e                     check_dest                                                 [NumLanes];
  wr_trk_t                   check_wr_idx                                               [NumLanes];
  logic       [NumLanes-1:0] check_legal;
  logic       [NumLanes-1:0] check_go_once;  // a GO that only one may reach its tracker
  logic       [NumLanes-1:0] check_rd_named;  // names a busy read tracker
  line_addr_t                check_clf_line                                             [NumLanes];

  // RSP APPLY STAGE
  logic       [NumLanes-1:0] apply_valid;
  h2d_rsp_t                  apply_rsp                                                  [NumLanes];
  dest_e                     apply_dest                                                 [NumLanes];
  wr_trk_t                   apply_wr_idx                                               [NumLanes];
  logic       [NumLanes-1:0] apply_go_once;
  logic       [NumLanes-1:0] apply_rd_named;
  line_addr_t                apply_line                                                 [NumLanes];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= '0;
    end else begin
      check_valid <= rsp_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (rsp_accept[lane]) check_rsp[lane] <= rsp_in[lane];
    end
  end

  // A GO still in the apply stage is not yet seen in the tracker flags, so it is compared here.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cqid_t    cqid;
      rd_flat_t flat;
      wr_cqid_t wr_cqid_idx;
      wr_trk_t  wr_idx;
      clf_trk_t clf_idx;
      logic     is_go;
      logic     go_seen;

      cqid = check_rsp[lane].cqid;
      flat = rd_flat_of(cqid[6+:BankW], cqid[RdTrkW-1:0]);
      wr_cqid_idx = cqid[WrCqidW-1:0];
      wr_idx = wr_entry[wr_cqid_idx];
      check_wr_idx[lane] = wr_idx;
      clf_idx = cqid[ClfTrkW-1:0];
      is_go = (check_rsp[lane].opcode == H2D_GO);
      check_dest[lane] = dest_of(cqid);
      check_rd_named[lane] = (check_dest[lane] == DEST_RD) && h2d_rt.busy[flat];
      check_clf_line[lane] = ((check_dest[lane] == DEST_CLF) && h2d_maint.clf_allocated[clf_idx]) ?
          h2d_maint.clf_line[clf_idx] : '0;

      go_seen = 1'b0;
      for (int older = 0; older < NumLanes; older++) begin
        if (apply_valid[older] && apply_go_once[older] && (apply_rsp[older].cqid == cqid)) go_seen = 1'b1;
      end

      unique case (check_dest[lane])
        DEST_RD: begin
          check_legal[lane] = is_go && h2d_rt.busy[flat] && !h2d_rt.go_received[flat] && !go_seen &&
              go_state_allowed(check_rsp[lane].go_state, h2d_rt.shared_only[flat], h2d_rt.own[flat]);
        end
        DEST_WR: begin
          check_legal[lane] = wr_bound[wr_cqid_idx] && h2d_wt.busy[wr_idx] && h2d_wt.expect_rsp[wr_idx];
        end
        DEST_CLF: begin
          check_legal[lane] = is_go && (check_rsp[lane].go_state == GO_I) && h2d_maint.clf_busy[clf_idx] && !go_seen;
        end
        DEST_CACHE_FLUSHED: begin
          check_legal[lane] = is_go && (check_rsp[lane].go_state == GO_I) && h2d_maint.cache_flushed_busy && !go_seen;
        end
        default: check_legal[lane] = 1'b0;
      endcase

      check_go_once[lane] = check_legal[lane] && (check_dest[lane] != DEST_WR);
    end

    // lane 1 after a GO to the same tracker on lane 0
    if (check_valid[0] && check_go_once[0] && (check_rsp[0].cqid == check_rsp[1].cqid)) begin
      check_legal[1]   = 1'b0;
      check_go_once[1] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid    <= '0;
      apply_go_once  <= '0;
      apply_rd_named <= '0;
    end else begin
      apply_valid    <= check_valid;
      apply_go_once  <= check_valid & check_go_once;
      apply_rd_named <= check_valid & check_rd_named;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (check_valid[lane]) begin
        apply_rsp[lane]    <= check_rsp[lane];
        apply_dest[lane]   <= check_legal[lane] ? check_dest[lane] : DEST_NONE;
        apply_wr_idx[lane] <= check_wr_idx[lane];
        apply_line[lane]   <= check_clf_line[lane];
      end
    end
  end

  // RSP OUTPUTS
  // Messages still in the pipeline at link-down are discarded, because their trackers are being
  // aborted. The link cannot become active again within the two stages.
  logic [NumLanes-1:0] apply_live;
  logic [NumLanes-1:0] rsp_drop;
  logic [NumLanes-1:0] apply_forward;

  assign apply_live = apply_valid & {NumLanes{link_active_now}};

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_rsp_out
    assign h2d_rt.rsp_valid[lane] = apply_live[lane] && (apply_dest[lane] == DEST_RD);
    assign h2d_rt.rsp_bank[lane] = apply_rsp[lane].cqid[6+:BankW];
    assign h2d_rt.rsp_idx[lane] = apply_rsp[lane].cqid[RdTrkW-1:0];
    assign h2d_rt.rsp_go_state[lane] = apply_rsp[lane].go_state;

    assign h2d_wt.rsp_valid[lane] = apply_live[lane] && (apply_dest[lane] == DEST_WR);
    assign h2d_wt.rsp_idx[lane] = apply_wr_idx[lane];
    assign h2d_wt.rsp_cqid[lane] = apply_rsp[lane].cqid[WrCqidW-1:0];
    assign h2d_wt.rsp_opcode[lane] = apply_rsp[lane].opcode;
    assign h2d_wt.rsp_go_state[lane] = apply_rsp[lane].go_state;
    assign h2d_wt.rsp_uqid[lane] = apply_rsp[lane].uqid;

    assign h2d_maint.rsp_valid[lane] = apply_live[lane] &&
        ((apply_dest[lane] == DEST_CLF) || (apply_dest[lane] == DEST_CACHE_FLUSHED));
    assign h2d_maint.rsp_cache_flushed[lane] = (apply_dest[lane] == DEST_CACHE_FLUSHED);
    assign h2d_maint.rsp_idx[lane] = apply_rsp[lane].cqid[ClfTrkW-1:0];
    assign h2d_maint.rsp_go_state[lane] = apply_rsp[lane].go_state;

    assign rsp_drop[lane] = apply_live[lane] && (apply_dest[lane] == DEST_NONE);
    assign apply_forward[lane] = apply_live[lane] && (apply_dest[lane] != DEST_NONE);
  end

  // DATA CHECK STAGE
  logic       data_accept;
  logic       data_check_valid;
  cqid_t      data_check_cqid;
  line_data_t data_check_data;
  logic       data_check_poison;
  logic       data_check_legal;
  rd_flat_t   data_check_flat;

  logic       data_check_wr_named;  // a bound write CQID, whose tracker takes no H2D Data
  line_addr_t data_check_wr_line;
  line_addr_t data_check_bind_line;
  line_addr_t data_check_rf_line;
  logic       data_check_bypass;
  dest_e      data_check_dest;
  clf_trk_t   data_check_clf_idx;
  logic       data_check_rd_named;
  line_addr_t data_check_clf_line;

  logic       data_apply_valid;
  logic       data_apply_legal;
  logic       data_apply_rd_named;
  cqid_t      data_apply_cqid;
  line_data_t data_apply_data;
  logic       data_apply_poison;
  line_addr_t data_apply_line;
  logic       data_drop;
  logic       data_forward;

  assign data_accept = h2d_data_valid && h2d_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_check_valid <= 1'b0;
    end else begin
      data_check_valid <= data_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      data_check_cqid   <= h2d_data_cqid;
      data_check_data   <= h2d_data_data;
      data_check_poison <= h2d_data_poison;
    end
  end

  // WRITE CQID LINES
  // Read when H2D Data is accepted, so an illegal Data for a bound write CQID logs the line of its
  // tracker. A binding in the accept cycle is taken from the bind port, because the register file
  // returns an undefined word for a read of the row it writes.
  iny_rf_1r1w #(
      .Depth(NumWrCqid),
      .Width(LineAddrW)
  ) u_wr_line (
      .clk    (clk),
      .rd_en  (data_accept),
      .rd_addr(h2d_data_cqid[WrCqidW-1:0]),
      .rd_data(data_check_rf_line),
      .wr_en  (h2d_wt.bind_valid),
      .wr_addr(h2d_wt.bind_cqid),
      .wr_data(h2d_wt.bind_line),
      .wr_mask({LineAddrW{1'b1}})
  );

  always_ff @(posedge clk) begin
    if (data_accept) begin
      data_check_bypass    <= h2d_wt.bind_valid && (h2d_wt.bind_cqid == h2d_data_cqid[WrCqidW-1:0]);
      data_check_bind_line <= h2d_wt.bind_line;
    end
  end

  assign data_check_wr_line = data_check_bypass ? data_check_bind_line : data_check_rf_line;
  assign data_check_wr_named = (dest_of(data_check_cqid) == DEST_WR) && wr_bound[data_check_cqid[WrCqidW-1:0]];

  assign data_check_flat = rd_flat_of(data_check_cqid[6+:BankW], data_check_cqid[RdTrkW-1:0]);
  assign data_check_dest = dest_of(data_check_cqid);
  assign data_check_clf_idx = data_check_cqid[ClfTrkW-1:0];
  assign data_check_rd_named = (data_check_dest == DEST_RD) && h2d_rt.busy[data_check_flat];
  assign data_check_clf_line = ((data_check_dest == DEST_CLF) && h2d_maint.clf_allocated[data_check_clf_idx]) ?
      h2d_maint.clf_line[data_check_clf_idx] : '0;
  assign data_check_legal = (dest_of(
      data_check_cqid
  ) == DEST_RD) && h2d_rt.busy[data_check_flat] && !h2d_rt.expect_no_data[data_check_flat] && !h2d_rt.data_received[
      data_check_flat] && !(data_apply_valid && data_apply_legal && (data_apply_cqid == data_check_cqid));

  // DATA APPLY STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_apply_valid    <= 1'b0;
      data_apply_legal    <= 1'b0;
      data_apply_rd_named <= 1'b0;
    end else begin
      data_apply_valid    <= data_check_valid;
      data_apply_legal    <= data_check_valid && data_check_legal;
      data_apply_rd_named <= data_check_valid && data_check_rd_named;
    end
  end

  always_ff @(posedge clk) begin
    if (data_check_valid) begin
      data_apply_cqid   <= data_check_cqid;
      data_apply_data   <= data_check_data;
      data_apply_poison <= data_check_poison;
      data_apply_line   <= data_check_wr_named ? data_check_wr_line : data_check_clf_line;
    end
  end

  assign data_forward       = data_apply_valid && data_apply_legal && link_active_now;
  assign h2d_rt.data_valid  = data_forward;
  assign h2d_rt.data_bank   = data_apply_cqid[6+:BankW];
  assign h2d_rt.data_idx    = data_apply_cqid[RdTrkW-1:0];
  assign h2d_rt.data        = data_apply_data;
  assign h2d_rt.data_poison = data_apply_poison;
  assign data_drop          = data_apply_valid && !data_apply_legal && link_active_now;

  // CREDITS
  // The check and apply stages are the input buffer. They hold at most four messages, below the
  // advertised depth, and an entry frees as it leaves the apply stage. Its credit is returned in
  // the next cycle, when the tracker already shows the message. At link activation the whole depth
  // is returned, less what is still in the check stage, because that frees later.
  logic [ RspCreditW-1:0] rsp_credit_pending;
  logic [ RspCreditW-1:0] rsp_credit_free;
  logic [ RspCreditW-1:0] rsp_credit_send;
  logic [DataCreditW-1:0] data_credit_pending;
  logic [DataCreditW-1:0] data_credit_free;
  logic                   data_credit_send;

  assign rsp_credit_free  = rsp_credit_pending + RspCreditW'(apply_valid[0]) + RspCreditW'(apply_valid[1]);
  assign rsp_credit_send  = (rsp_credit_free > RspCreditW'(2)) ? RspCreditW'(2) : rsp_credit_free;
  assign data_credit_free = data_credit_pending + DataCreditW'(data_apply_valid);
  assign data_credit_send = (data_credit_free != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credit_pending     <= '0;
      h2d_rsp_credit_return  <= '0;
      data_credit_pending    <= '0;
      h2d_data_credit_return <= 1'b0;
    end else if (!link_active_now) begin
      rsp_credit_pending     <= '0;
      h2d_rsp_credit_return  <= '0;
      data_credit_pending    <= '0;
      h2d_data_credit_return <= 1'b0;
    end else if (link_rise) begin
      rsp_credit_pending <= RspCreditW'(H2dRspDepth) - RspCreditW'(check_valid[0]) - RspCreditW'(check_valid[1]);
      h2d_rsp_credit_return <= '0;
      data_credit_pending <= DataCreditW'(H2dDataDepth) - DataCreditW'(data_check_valid);
      h2d_data_credit_return <= 1'b0;
    end else begin
      rsp_credit_pending     <= rsp_credit_free - rsp_credit_send;
      h2d_rsp_credit_return  <= rsp_credit_send[1:0];
      data_credit_pending    <= data_credit_free - DataCreditW'(data_credit_send);
      h2d_data_credit_return <= data_credit_send;
    end
  end

  // ERROR LANE
  // A dropped message that names a busy read tracker takes its line from a copy of the tracker
  // lines, read after the merge of the three queues. A CLFlush tracker's line and a bound write
  // CQID's line are taken in the check stage. Every other drop logs address 0.
  typedef struct packed {
    cqid_t      cqid;
    line_addr_t line;
    logic       rd_named;  // line still to be read from the read-tracker copy
  } dropped_t;

  logic     [NumErrInputs-1:0] err_push;
  dropped_t                    err_push_entry[NumErrInputs];
  logic     [NumErrInputs-1:0] err_not_empty;
  logic     [NumErrInputs-1:0] err_full;
  dropped_t                    err_head      [NumErrInputs];
  logic     [NumErrInputs-1:0] err_taken;

  // Illegal messages beyond what the queues hold in a burst are not logged.
  for (genvar src = 0; src < NumErrInputs; src++) begin : g_err_queue
    // The fill level is not needed, only the full flag.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(ErrQueueDepth+1)-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */

    if (src < NumLanes) begin : g_rsp
      assign err_push[src] = rsp_drop[src] && !err_full[src];
      assign err_push_entry[src] = '{
              cqid: apply_rsp[src].cqid,
              line: apply_line[src],
              rd_named: apply_rd_named[src]
          };
    end else begin : g_data
      assign err_push[src] = data_drop && !err_full[src];
      assign err_push_entry[src] = '{cqid: data_apply_cqid, line: data_apply_line, rd_named: data_apply_rd_named};
    end

    iny_fifo #(
        .Depth(ErrQueueDepth),
        .Width($bits(dropped_t))
    ) u_err_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (err_push[src]),
        .push_data(err_push_entry[src]),
        .pop      (err_taken[src]),
        .head     (err_head[src]),
        .not_empty(err_not_empty[src]),
        .full     (err_full[src]),
        .count    (count)
    );
  end

  // QUEUE MERGE
  dropped_t err_granted;
  logic     pick_valid;
  dropped_t pick;

  iny_rr_arb #(
      .Width(NumErrInputs)
  ) u_err_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(err_not_empty),
      .advance(1'b1),
      .grant  (err_taken)
  );

  always_comb begin
    err_granted = '0;
    for (int src = 0; src < NumErrInputs; src++) begin
      if (err_taken[src]) err_granted = err_head[src];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= (err_taken != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (err_taken != '0) pick <= err_granted;
  end

  // READ-TRACKER LINES
  // One copy per bank, written at allocation and read for the picked error.
  logic       lookup_valid;
  dropped_t   lookup;
  line_addr_t lookup_rf_line[NumBanks];
  line_addr_t lookup_line;

  for (genvar b = 0; b < NumBanks; b++) begin : g_rd_line
    iny_rf_1r1w #(
        .Depth(RdTrkPerBank),
        .Width(LineAddrW)
    ) u_rd_line (
        .clk    (clk),
        .rd_en  (pick_valid && pick.rd_named && (pick.cqid[6+:BankW] == bank_t'(b))),
        .rd_addr(pick.cqid[RdTrkW-1:0]),
        .rd_data(lookup_rf_line[b]),
        .wr_en  (h2d_rt.alloc_valid[b]),
        .wr_addr(h2d_rt.alloc_idx[b]),
        .wr_data(h2d_rt.alloc_line[b]),
        .wr_mask({LineAddrW{1'b1}})
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) lookup <= pick;
  end

  assign lookup_line = lookup.rd_named ? lookup_rf_line[lookup.cqid[6+:BankW]] : lookup.line;

  // ALLOCATION HOLD
  // A tracker seen busy in the check stage may retire in that cycle and be allocated again in
  // the next, which would overwrite its line before the lookup. Allocation is therefore held
  // from the cycle after the check until the cycle of the lookup read.
  logic [LookupCountW-1:0] lookups_pending;
  logic [LookupCountW-1:0] lookups_pushed;
  logic                    lookup_read;
  logic                    rd_drop_check;
  logic                    rd_drop_apply;
  logic                    alloc_hold_q;

  always_comb begin
    lookups_pushed = '0;
    for (int src = 0; src < NumErrInputs; src++) begin
      lookups_pushed += LookupCountW'(err_push[src] && err_push_entry[src].rd_named);
    end
  end

  assign lookup_read = pick_valid && pick.rd_named;
  assign rd_drop_check = ((check_valid & check_rd_named & ~check_legal) != '0) ||
      (data_check_valid && data_check_rd_named && !data_check_legal);
  assign rd_drop_apply = ((rsp_drop & apply_rd_named) != '0) || (data_drop && data_apply_rd_named);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_pending <= '0;
      alloc_hold_q    <= 1'b0;
    end else begin
      lookups_pending <= lookups_pending + lookups_pushed - LookupCountW'(lookup_read);
      alloc_hold_q    <= rd_drop_check || rd_drop_apply || (lookups_pending != '0);
    end
  end

  assign h2d_rt.alloc_hold = alloc_hold_q;

  // LOG OUTPUT
  logic       out_valid;
  err_event_t out_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) out_err <= '{err_class: ERR_PROTOCOL, tag: lookup.cqid, line: lookup_line};
  end

  assign events.err_valid[ErrSrcH2d] = out_valid;
  assign events.err[ErrSrcH2d]       = out_err;

endmodule
