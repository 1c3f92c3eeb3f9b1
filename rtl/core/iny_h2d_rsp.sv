// H2D Rsp lanes: credits, write CQID table, legality check and delivery to the trackers.
module iny_h2d_rsp
  import iny_pkg::*;
  import iny_h2d_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_active,

    iny_h2d_rt_if.h2d    h2d_rt,
    iny_h2d_wt_if.h2d    h2d_wt,
    iny_h2d_maint_if.h2d h2d_maint,
    iny_h2d_drop_if.rsp  drop,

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
    output logic        [1:0] h2d_rsp_credit_return
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned RspCreditW = $clog2(H2dRspDepth + 1);

  function automatic logic go_state_allowed(go_state_e state, logic shared, logic owning);
    if (state == GO_ERR) return 1'b1;
    if (owning) return (state == GO_M) || (state == GO_E);
    if (shared) return (state == GO_S) || (state == GO_I);
    return (state == GO_M) || (state == GO_E) || (state == GO_S) || (state == GO_I);
  endfunction

  // ACCEPT
  logic link_active_q;
  logic link_rise;

  assign h2d_rsp_ready = link_active;
  assign link_rise     = link_active && !link_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= link_active;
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
    end else if (!link_active) begin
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

  assign drop.wr_bound = wr_bound;

  // CHECK STAGE
  logic       [NumLanes-1:0] check_valid;
  h2d_rsp_t                  check_rsp      [NumLanes];
  dest_e                     check_dest     [NumLanes];
  wr_trk_t                   check_wr_idx   [NumLanes];
  logic       [NumLanes-1:0] check_legal;
  logic       [NumLanes-1:0] check_go_once;  // a GO that only one may reach its tracker
  logic       [NumLanes-1:0] check_rd_named;  // names a busy read tracker
  err_class_e                check_class    [NumLanes];
  line_addr_t                check_clf_line [NumLanes];
  rd_gen_t                   check_gen      [NumLanes];

  // APPLY STAGE
  logic       [NumLanes-1:0] apply_valid;
  h2d_rsp_t                  apply_rsp      [NumLanes];
  dest_e                     apply_dest     [NumLanes];
  wr_trk_t                   apply_wr_idx   [NumLanes];
  logic       [NumLanes-1:0] apply_go_once;
  logic       [NumLanes-1:0] apply_rd_named;
  err_class_e                apply_class    [NumLanes];
  line_addr_t                apply_line     [NumLanes];
  rd_gen_t                   apply_gen      [NumLanes];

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
  // GO_WritePull_Drop to a busy tracker is an illegal drop whatever the tracker expects, and
  // every other drop is an illegal message.
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cqid_t    cqid;
      rd_flat_t flat;
      wr_cqid_t wr_cqid_idx;
      wr_trk_t  wr_idx;
      clf_trk_t clf_idx;
      logic     is_go;
      logic     go_seen;
      logic     named_busy;

      cqid = check_rsp[lane].cqid;
      flat = rd_flat_of(cqid[6+:BankW], cqid[RdTrkW-1:0]);
      wr_cqid_idx = cqid[WrCqidW-1:0];
      wr_idx = wr_entry[wr_cqid_idx];
      check_wr_idx[lane] = wr_idx;
      clf_idx = cqid[ClfTrkW-1:0];
      is_go = (check_rsp[lane].opcode == H2D_GO);
      check_dest[lane] = dest_of(cqid);
      check_rd_named[lane] = (check_dest[lane] == DEST_RD) && h2d_rt.busy[flat];
      check_gen[lane] = drop.rd_gen[flat];
      check_clf_line[lane] = ((check_dest[lane] == DEST_CLF) && h2d_maint.clf_allocated[clf_idx]) ?
          h2d_maint.clf_line[clf_idx] : '0;

      go_seen = 1'b0;
      for (int older = 0; older < NumLanes; older++) begin
        if (apply_valid[older] && apply_go_once[older] && (apply_rsp[older].cqid == cqid)) go_seen = 1'b1;
      end

      named_busy = 1'b0;
      unique case (check_dest[lane])
        DEST_RD: begin
          named_busy = h2d_rt.busy[flat];
          check_legal[lane] = is_go && h2d_rt.busy[flat] && !h2d_rt.go_received[flat] && !go_seen &&
              go_state_allowed(check_rsp[lane].go_state, h2d_rt.shared_only[flat], h2d_rt.own[flat]);
        end
        DEST_WR: begin
          check_legal[lane] = wr_bound[wr_cqid_idx] && h2d_wt.busy[wr_idx] && h2d_wt.expect_rsp[wr_idx];
        end
        DEST_CLF: begin
          named_busy = h2d_maint.clf_allocated[clf_idx];
          check_legal[lane] = is_go && (check_rsp[lane].go_state == GO_I) && h2d_maint.clf_busy[clf_idx] && !go_seen;
        end
        DEST_CACHE_FLUSHED: begin
          named_busy = h2d_maint.cache_flushed_busy;
          check_legal[lane] = is_go && (check_rsp[lane].go_state == GO_I) && h2d_maint.cache_flushed_busy && !go_seen;
        end
        default: check_legal[lane] = 1'b0;
      endcase

      check_class[lane] = (named_busy && (check_rsp[lane].opcode == H2D_GO_WRITE_PULL_DROP)) ?
          ERR_ILLEGAL_DROP : ERR_PROTOCOL;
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
        apply_class[lane]  <= check_class[lane];
        apply_line[lane]   <= check_clf_line[lane];
        apply_gen[lane]    <= check_gen[lane];
      end
    end
  end

  // OUTPUTS
  // Messages still in the pipeline at link-down are discarded, because their trackers are being
  // aborted. The link cannot become active again within the two stages.
  logic [NumLanes-1:0] apply_live;
  logic [NumLanes-1:0] rsp_drop;
  logic [NumLanes-1:0] apply_forward;

  assign apply_live = apply_valid & {NumLanes{link_active}};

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

    assign drop.rsp_valid[lane] = rsp_drop[lane];
    assign drop.rsp_class[lane] = apply_class[lane];
    assign drop.rsp_cqid[lane] = apply_rsp[lane].cqid;
    assign drop.rsp_line[lane] = apply_line[lane];
    assign drop.rsp_rd_named[lane] = apply_rd_named[lane];
    assign drop.rsp_gen[lane] = apply_gen[lane];
  end

  // CREDITS
  // The check and apply stages are the input buffer. They hold at most four messages, below the
  // advertised depth, and an entry frees as it leaves the apply stage. Its credit is returned in
  // the next cycle, when the tracker already shows the message. At link activation the whole depth
  // is returned, less what is still in the check stage, because that frees later.
  logic [RspCreditW-1:0] credit_pending;
  logic [RspCreditW-1:0] credit_free;
  logic [RspCreditW-1:0] credit_send;

  assign credit_free = credit_pending + RspCreditW'(apply_valid[0]) + RspCreditW'(apply_valid[1]);
  assign credit_send = (credit_free > RspCreditW'(2)) ? RspCreditW'(2) : credit_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_pending        <= '0;
      h2d_rsp_credit_return <= '0;
    end else if (!link_active) begin
      credit_pending        <= '0;
      h2d_rsp_credit_return <= '0;
    end else if (link_rise) begin
      credit_pending        <= RspCreditW'(H2dRspDepth) - RspCreditW'(check_valid[0]) - RspCreditW'(check_valid[1]);
      h2d_rsp_credit_return <= '0;
    end else begin
      credit_pending        <= credit_free - credit_send;
      h2d_rsp_credit_return <= credit_send[1:0];
    end
  end

endmodule
