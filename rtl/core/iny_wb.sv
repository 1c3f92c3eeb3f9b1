// Write trackers: allocation, line CAM, host answers, snoop actions and ages.
module iny_wb
  import iny_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           iny_wt_if.wb                         wt,
           iny_h2d_wt_if.wb                     h2d_wt,
           iny_linebuf_if.buffer                wtbuf,
           iny_d2h_if.wb                        d2h,
           iny_cmpl_if.source                   cmpl,
           iny_csr_if.unit                      csr,
           iny_event_if.source                  events,
    output logic                 [NumPorts-1:0] weak_orphaned
);

  localparam int unsigned CmplLane = CmplSrcWb;
  localparam int unsigned ErrLane = ErrSrcWb;
  localparam int unsigned AgeW = 3;
  localparam int unsigned TickW = 24;

  typedef logic [NumWrTrk-1:0] trk_vec_t;

  // What one host answer does to its tracker.
  typedef struct packed {
    logic       take_pull;
    logic       set_go;
    logic       clear_ext;
    logic       set_error;
    logic       log;
    err_class_e log_class;
  } answer_t;

  typedef struct packed {
    logic go_seen;
    logic pull_seen;
    logic need_ext;
  } phase_t;

  function automatic answer_t decode_answer(d2h_req_op_e opcode, phase_t phase, h2d_rsp_op_e msg, go_state_e go_state);
    answer_t answer;
    logic    weak_op;
    logic    pull_go;
    answer = '0;
    answer.log_class = ERR_PROTOCOL;
    weak_op = (opcode == D2H_WO_WR_INV) || (opcode == D2H_WO_WR_INV_F);
    pull_go          = (opcode == D2H_DIRTY_EVICT) || (opcode == D2H_CLEAN_EVICT) || (opcode == D2H_ITOM_WR) ||
        ((opcode == D2H_WR_INV) && !phase.pull_seen);
    case (msg)
      H2D_GO_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && pull_go;
        answer.set_go    = answer.take_pull;
      end
      H2D_GO_ERR_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && ((pull_go && (opcode != D2H_CLEAN_EVICT)) || weak_op);
        answer.set_go    = answer.take_pull;
        answer.clear_ext = answer.take_pull;
        answer.set_error = answer.take_pull;
        answer.log_class = answer.take_pull ? ERR_GO_ERR_WRITE_PULL : ERR_PROTOCOL;
      end
      H2D_GO_WRITE_PULL_DROP: begin
        answer.set_go = !phase.go_seen;
        if (!phase.go_seen && (opcode != D2H_CLEAN_EVICT)) begin
          answer.clear_ext = 1'b1;
          answer.set_error = 1'b1;
          answer.log_class = ERR_ILLEGAL_DROP;
        end
      end
      H2D_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && !phase.pull_seen && (opcode == D2H_WR_INV);
      end
      H2D_GO: begin
        if (!phase.go_seen && (opcode == D2H_CLEAN_EVICT_NO_DATA) && (go_state == GO_I)) begin
          answer.set_go = 1'b1;
        end
        if (!phase.go_seen && (opcode == D2H_WR_INV) && phase.pull_seen) begin
          answer.set_go    = (go_state == GO_I) || (go_state == GO_ERR);
          answer.set_error = (go_state == GO_ERR);
          answer.log_class = (go_state == GO_ERR) ? ERR_GO_ERR : ERR_PROTOCOL;
        end
      end
      H2D_FAST_GO_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && weak_op;
        answer.set_go    = answer.take_pull;
      end
      H2D_EXT_CMP: begin
        answer.clear_ext = weak_op && phase.need_ext;
      end
      default: ;
    endcase
    answer.log = answer.set_error || !(answer.take_pull || answer.set_go || answer.clear_ext);
    return answer;
  endfunction

  // TRACKER STATE
  trk_vec_t    busy;
  trk_vec_t    has_data;
  trk_vec_t    expects_data;
  trk_vec_t    req_issued;
  trk_vec_t    pull_committed;
  trk_vec_t    data_left;
  trk_vec_t    is_evict;
  trk_vec_t    is_dirty;
  trk_vec_t    complete;
  trk_vec_t    weak_write;
  trk_vec_t    go_seen;
  trk_vec_t    pull_seen;
  trk_vec_t    need_ext;
  trk_vec_t    error;
  trk_vec_t    pull_pending;
  trk_vec_t    fwd_pending;
  trk_vec_t    cancelled;
  trk_vec_t    orphaned;
  trk_vec_t    timed_out;
  d2h_req_op_e opcode         [NumWrTrk];
  uqid_t       pull_uqid      [NumWrTrk];
  uqid_t       fwd_uqid       [NumWrTrk];
  port_t       cmpl_port      [NumWrTrk];

  // The CAM compares every line each cycle, so the lines are a packed array and stay in flops
  // rather than being taken for a RAM.
  logic [NumWrTrk-1:0][LineAddrW-1:0] line;

  logic        abort;
  trk_vec_t    snoop_block;
  trk_vec_t    issue_take;
  trk_vec_t    fwd_take;
  trk_vec_t    pull_take;
  trk_vec_t    retire;
  trk_vec_t    orphan_take;

  assign abort = !csr.link_active;

  always_comb begin
    snoop_block = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (wt.snoop_valid[b]) snoop_block[wt.snoop_idx[b]] = 1'b1;
    end
  end

  // ALLOCATION GRANT
  logic      [NumBanks-1:0] gnt_q;
  logic                     gnt_weak_q;
  wr_trk_t                  gnt_idx_q;
  logic      [NumBanks-1:0] alloc_eligible;
  logic      [NumBanks-1:0] alloc_grant;
  trk_vec_t                 free_vec;
  logic                     free_any;
  wr_trk_t                  free_idx;
  logic      [    WrTrkW:0] weak_count;
  logic      [    WrTrkW:0] weak_in_use;
  logic                     weak_ok;
  logic                     grant_any;
  logic                     alloc_any;
  wr_alloc_t                alloc_pick;

  always_comb begin
    free_vec = ~busy;
    if (gnt_q != '0) free_vec[gnt_idx_q] = 1'b0;
    free_any = (free_vec != '0);
    free_idx = '0;
    for (int i = NumWrTrk - 1; i >= 0; i--) begin
      if (free_vec[i]) free_idx = wr_trk_t'(i);
    end
  end

  assign weak_in_use = weak_count + (WrTrkW + 1)'(gnt_weak_q);
  assign weak_ok = (weak_in_use < csr.ctrl.weak_write_cap);
  assign alloc_eligible = (free_any && !abort) ? (wt.alloc_req & ~(wt.alloc_req_weak &{NumBanks{!weak_ok}})) : '0;
  assign grant_any = (alloc_eligible != '0);

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_alloc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(alloc_eligible),
      .advance(grant_any),
      .grant  (alloc_grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gnt_q      <= '0;
      gnt_weak_q <= 1'b0;
    end else begin
      gnt_q      <= alloc_grant;
      gnt_weak_q <= ((alloc_grant & wt.alloc_req_weak) != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) gnt_idx_q <= free_idx;
  end

  assign wt.alloc_gnt = gnt_q;
  assign wt.alloc_idx = gnt_idx_q;

  always_comb begin
    alloc_pick = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (wt.alloc_valid[b]) alloc_pick = alloc_pick | wt.alloc[b];
    end
  end
  assign alloc_any = (wt.alloc_valid != '0);

  // HOST ANSWERS
  // Lane 1 sees the effect of lane 0 when both name one tracker, because the lanes are taken in order.
  phase_t  phase0;
  phase_t  phase1;
  answer_t answer0;
  answer_t answer1;
  logic    same_trk;

  assign phase0   = '{go_seen[h2d_wt.rsp_idx[0]], pull_seen[h2d_wt.rsp_idx[0]], need_ext[h2d_wt.rsp_idx[0]]};
  assign answer0  = decode_answer(opcode[h2d_wt.rsp_idx[0]], phase0, h2d_wt.rsp_opcode[0], h2d_wt.rsp_go_state[0]);
  assign same_trk = h2d_wt.rsp_valid[0] && (h2d_wt.rsp_idx[0] == h2d_wt.rsp_idx[1]);

  always_comb begin
    phase1 = '{go_seen[h2d_wt.rsp_idx[1]], pull_seen[h2d_wt.rsp_idx[1]], need_ext[h2d_wt.rsp_idx[1]]};
    if (same_trk) begin
      phase1.go_seen   = phase1.go_seen | answer0.set_go;
      phase1.pull_seen = phase1.pull_seen | answer0.take_pull;
      phase1.need_ext  = phase1.need_ext & !answer0.clear_ext;
    end
  end
  assign answer1 = decode_answer(opcode[h2d_wt.rsp_idx[1]], phase1, h2d_wt.rsp_opcode[1], h2d_wt.rsp_go_state[1]);

  logic    [1:0] rsp_apply;
  answer_t       answer    [2];

  assign rsp_apply[0] = h2d_wt.rsp_valid[0] && busy[h2d_wt.rsp_idx[0]] && req_issued[h2d_wt.rsp_idx[0]] && !abort;
  assign rsp_apply[1] = h2d_wt.rsp_valid[1] && busy[h2d_wt.rsp_idx[1]] && req_issued[h2d_wt.rsp_idx[1]] && !abort;
  assign answer[0] = answer0;
  assign answer[1] = answer1;

  // TRACKER UPDATE
  trk_vec_t busy_next;
  trk_vec_t has_data_next;
  trk_vec_t go_seen_next;
  trk_vec_t pull_seen_next;
  trk_vec_t need_ext_next;
  trk_vec_t error_next;
  trk_vec_t pull_pending_next;
  trk_vec_t fwd_pending_next;
  trk_vec_t cancelled_next;
  trk_vec_t data_left_next;
  trk_vec_t req_issued_next;
  trk_vec_t pull_committed_next;
  trk_vec_t orphaned_next;
  trk_vec_t timed_out_next;
  trk_vec_t age_full;
  trk_vec_t waiting;
  logic     tick;

  always_comb begin
    busy_next           = busy & ~retire;
    orphaned_next       = (orphaned | orphan_take) & ~retire;
    timed_out_next      = (timed_out | (tick ? (waiting & age_full) : '0)) & ~orphan_take & ~retire;
    has_data_next       = has_data;
    go_seen_next        = go_seen;
    pull_seen_next      = pull_seen;
    need_ext_next       = need_ext;
    error_next          = error;
    pull_pending_next   = pull_pending & ~pull_take;
    fwd_pending_next    = fwd_pending & ~fwd_take;
    cancelled_next      = cancelled;
    data_left_next      = data_left;
    req_issued_next     = req_issued | issue_take;
    pull_committed_next = pull_committed | pull_take;

    if (wtbuf.valid) has_data_next[wtbuf.idx] = 1'b1;

    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_apply[lane]) begin
        if (answer[lane].take_pull) begin
          pull_pending_next[h2d_wt.rsp_idx[lane]] = 1'b1;
          pull_seen_next[h2d_wt.rsp_idx[lane]]    = 1'b1;
        end
        if (answer[lane].set_go) go_seen_next[h2d_wt.rsp_idx[lane]] = 1'b1;
        if (answer[lane].clear_ext) need_ext_next[h2d_wt.rsp_idx[lane]] = 1'b0;
        if (answer[lane].set_error) error_next[h2d_wt.rsp_idx[lane]] = 1'b1;
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (wt.snoop_valid[b] && wt.snoop_cancel[b]) cancelled_next[wt.snoop_idx[b]] = 1'b1;
      if (wt.snoop_valid[b] && wt.snoop_take_data[b]) begin
        fwd_pending_next[wt.snoop_idx[b]] = 1'b1;
        data_left_next[wt.snoop_idx[b]]   = 1'b1;
      end
    end

    if (abort) begin
      pull_pending_next = '0;
      fwd_pending_next  = '0;
      timed_out_next    = '0;
    end

    if (alloc_any) begin
      busy_next[gnt_idx_q]           = 1'b1;
      go_seen_next[gnt_idx_q]        = 1'b0;
      pull_seen_next[gnt_idx_q]      = 1'b0;
      need_ext_next[gnt_idx_q]       = (alloc_pick.opcode == D2H_WO_WR_INV) || (alloc_pick.opcode == D2H_WO_WR_INV_F);
      error_next[gnt_idx_q]          = 1'b0;
      pull_pending_next[gnt_idx_q]   = 1'b0;
      fwd_pending_next[gnt_idx_q]    = 1'b0;
      cancelled_next[gnt_idx_q]      = 1'b0;
      data_left_next[gnt_idx_q]      = 1'b0;
      req_issued_next[gnt_idx_q]     = 1'b0;
      pull_committed_next[gnt_idx_q] = 1'b0;
      timed_out_next[gnt_idx_q]      = 1'b0;
      has_data_next[gnt_idx_q]       = wtbuf.valid && (wtbuf.idx == gnt_idx_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= '0;
      has_data       <= '0;
      expects_data   <= '0;
      req_issued     <= '0;
      pull_committed <= '0;
      data_left      <= '0;
      is_evict       <= '0;
      is_dirty       <= '0;
      complete       <= '0;
      weak_write     <= '0;
      go_seen        <= '0;
      pull_seen      <= '0;
      need_ext       <= '0;
      error          <= '0;
      pull_pending   <= '0;
      fwd_pending    <= '0;
      cancelled      <= '0;
      orphaned       <= '0;
      timed_out      <= '0;
    end else begin
      busy           <= busy_next;
      has_data       <= has_data_next;
      req_issued     <= req_issued_next;
      pull_committed <= pull_committed_next;
      data_left      <= data_left_next;
      go_seen        <= go_seen_next;
      pull_seen      <= pull_seen_next;
      need_ext       <= need_ext_next;
      error          <= error_next;
      pull_pending   <= pull_pending_next;
      fwd_pending    <= fwd_pending_next;
      cancelled      <= cancelled_next;
      orphaned       <= orphaned_next;
      timed_out      <= timed_out_next;
      if (alloc_any) begin
        expects_data[gnt_idx_q] <= alloc_pick.has_data;
        is_evict[gnt_idx_q]     <= (alloc_pick.opcode == D2H_DIRTY_EVICT) ||
            (alloc_pick.opcode == D2H_CLEAN_EVICT) || (alloc_pick.opcode == D2H_CLEAN_EVICT_NO_DATA);
        is_dirty[gnt_idx_q] <= (alloc_pick.opcode == D2H_DIRTY_EVICT);
        complete[gnt_idx_q] <= alloc_pick.complete;
        weak_write[gnt_idx_q] <= alloc_pick.weak_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_any) begin
      opcode[gnt_idx_q]    <= alloc_pick.opcode;
      line[gnt_idx_q]      <= alloc_pick.line;
      cmpl_port[gnt_idx_q] <= alloc_pick.port;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_apply[lane] && answer[lane].take_pull) pull_uqid[h2d_wt.rsp_idx[lane]] <= h2d_wt.rsp_uqid[lane];
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (wt.snoop_valid[b] && wt.snoop_take_data[b]) fwd_uqid[wt.snoop_idx[b]] <= wt.snoop_uqid[b];
    end
  end

  // LOOKUP CAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt.match_valid <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        wt.match_valid[b] <= 1'b0;
        for (int i = 0; i < NumWrTrk; i++) begin
          if (wt.lookup_valid[b] && busy[i] && (line[i] == wt.lookup_line[b])) wt.match_valid[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      wt.match_idx[b] <= '0;
      for (int i = 0; i < NumWrTrk; i++) begin
        if (busy[i] && (line[i] == wt.lookup_line[b])) wt.match_idx[b] <= wr_trk_t'(i);
      end
    end
  end

  // LIVE FLAGS
  assign wt.busy           = busy;
  assign wt.retiring       = retire;
  assign wt.is_evict       = is_evict;
  assign wt.is_dirty       = is_dirty;
  assign wt.req_issued     = req_issued;
  assign wt.pull_committed = pull_committed;
  assign wt.data_left      = data_left;
  assign wt.orphaned       = orphaned;
  assign h2d_wt.busy       = busy;
  assign h2d_wt.expect_rsp = req_issued;

  // TIMEOUTS
  // Ages count ticks from allocation and stop at 7. A tracker still waiting for a host message at the
  // next tick has reached 8 and times out.
  logic     [TickW-1:0] tick_count;
  logic     [ AgeW-1:0] age        [NumWrTrk];
  trk_vec_t             port_weak  [NumPorts];

  assign waiting = busy & ~orphaned & ~cancelled & (~go_seen | need_ext);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else if (csr.ctrl.timeout_tick == '0) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else if (tick_count == '0) begin
      tick_count <= csr.ctrl.timeout_tick - 1'b1;
      tick       <= 1'b1;
    end else begin
      tick_count <= tick_count - 1'b1;
      tick       <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumWrTrk; i++) begin
        age[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumWrTrk; i++) begin
        if (alloc_any && (gnt_idx_q == wr_trk_t'(i))) begin
          age[i] <= '0;
        end else if (tick && busy[i] && !age_full[i]) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumWrTrk; i++) begin
      age_full[i] = (age[i] == '1);
    end
  end

  // ORPHANED WEAK WRITES PER PORT
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumWrTrk; i++) begin
        port_weak[p][i] = weak_write[i] && (cmpl_port[i] == port_t'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_orphaned <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        weak_orphaned[p] <= ((orphaned & port_weak[p]) != '0);
      end
    end
  end

  // WEAK WRITE COUNT
  logic [1:0] weak_retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_count <= '0;
    end else begin
      weak_count <= weak_count + (WrTrkW + 1)'(alloc_any && alloc_pick.weak_write) -
          (WrTrkW + 1)'(weak_retire[0]) - (WrTrkW + 1)'(weak_retire[1]);
    end
  end

  // REQUEST ISSUE AND DATA READS
  trk_vec_t issue_ready;
  trk_vec_t fwd_ready;
  trk_vec_t pull_ready;

  assign issue_ready = busy & ~req_issued & ~cancelled & (has_data | ~expects_data);
  assign fwd_ready   = fwd_pending & has_data;
  assign pull_ready  = pull_pending & ~snoop_block;

  logic     [NumWrCqid-1:0] cqid_free;
  logic     [          1:0] release_valid;
  wr_cqid_t                 release_cqid  [2];

  iny_wb_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_active   (csr.link_active),
      .alloc_valid   (alloc_any),
      .alloc_idx     (gnt_idx_q),
      .alloc_opcode  (alloc_pick.opcode),
      .alloc_line    (alloc_pick.line),
      .issue_ready   (issue_ready),
      .cancelled     (cancelled),
      .snoop_valid   (wt.snoop_valid),
      .snoop_idx     (wt.snoop_idx),
      .issue_take    (issue_take),
      .req_valid     (d2h.req_valid[ReqSrcWb]),
      .req           (d2h.req[ReqSrcWb]),
      .req_ready     (d2h.req_ready[ReqSrcWb]),
      .bind_valid    (h2d_wt.bind_valid),
      .bind_cqid     (h2d_wt.bind_cqid),
      .bind_idx      (h2d_wt.bind_idx),
      .release_valid (release_valid),
      .release_cqid  (release_cqid),
      .cqid_free     (cqid_free),
      .fwd_ready     (fwd_ready),
      .pull_ready    (pull_ready),
      .pull_uqid     (pull_uqid),
      .fwd_uqid      (fwd_uqid),
      .data_left     (data_left),
      .fwd_take      (fwd_take),
      .pull_take     (pull_take),
      .pull_commit   (events.pull),
      .buf_wr_valid  (wtbuf.valid),
      .buf_wr_idx    (wtbuf.idx),
      .buf_wr_data   (wtbuf.data),
      .buf_wr_byte_en(wtbuf.byte_en),
      .buf_wr_poison (wtbuf.poison),
      .wr_data_valid (d2h.wr_data_valid),
      .wr_data       (d2h.wr_data),
      .wr_data_ready (d2h.wr_data_ready)
  );

  // RETIREMENT, TIMEOUT ANSWERS AND ERRORS
  trk_vec_t         done;
  trk_vec_t         dirty_lost;
  logic       [1:0] answer_log;
  logic       [1:0] answer_log_drop;
  err_class_e       answer_class    [2];
  wr_trk_t          answer_idx      [2];
  wr_cqid_t         answer_cqid     [2];

  assign dirty_lost = is_dirty & ~data_left & ~pull_committed;
  assign done = busy & (abort ? '1 : (~fwd_pending & ~pull_pending & (has_data | ~expects_data) &
      (cancelled | (go_seen & ~need_ext))));

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      answer_log[lane]   = rsp_apply[lane] && answer[lane].log;
      answer_class[lane] = answer[lane].log_class;
      answer_idx[lane]   = h2d_wt.rsp_idx[lane];
      answer_cqid[lane]  = h2d_wt.rsp_cqid[lane];
    end
  end

  logic        [1:0] cmpl_valid;
  completion_t       cmpl_out   [2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_cmpl
    assign cmpl.valid[CmplLane+lane] = cmpl_valid[lane];
    assign cmpl.cmpl[CmplLane+lane]  = cmpl_out[lane];
  end

  assign h2d_wt.bind_line     = d2h.req[ReqSrcWb].line;
  assign h2d_wt.release_valid = release_valid;
  assign h2d_wt.release_cqid  = release_cqid;

  iny_wb_retire u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .alloc_valid    (alloc_any),
      .alloc_idx      (gnt_idx_q),
      .alloc_line     (alloc_pick.line),
      .alloc_port     (alloc_pick.port),
      .alloc_burst    (alloc_pick.burst),
      .bind_valid     (h2d_wt.bind_valid),
      .bind_idx       (h2d_wt.bind_idx),
      .bind_cqid      (h2d_wt.bind_cqid),
      .done           (done),
      .dirty_lost     (dirty_lost),
      .timeout_ready  (timed_out & waiting),
      .bound          (req_issued),
      .orphaned       (orphaned),
      .complete       (complete),
      .error          (error),
      .weak_write     (weak_write),
      .retire         (retire),
      .orphan_take    (orphan_take),
      .weak_retire    (weak_retire),
      .release_valid  (release_valid),
      .release_cqid   (release_cqid),
      .answer_log     (answer_log),
      .answer_class   (answer_class),
      .answer_idx     (answer_idx),
      .answer_cqid    (answer_cqid),
      .answer_log_drop(answer_log_drop),
      .cmpl_valid     (cmpl_valid),
      .cmpl           (cmpl_out),
      .err_valid      (events.err_valid[ErrLane]),
      .err            (events.err[ErrLane])
  );

endmodule
