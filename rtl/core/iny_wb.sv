// Write trackers: entries held by the banks, entry table, line CAM, request issue and retirement.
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
  localparam int unsigned WeakCountW = WrTrkW + 2;

  typedef logic [NumWrTrk-1:0] trk_vec_t;

  // ENTRIES HELD BY THE BANKS
  trk_vec_t                    alloc_hit;
  trk_vec_t                    retire;
  trk_vec_t                    weak_write;
  trk_vec_t                    held;
  trk_vec_t                    free;
  logic                        abort;
  logic       [           1:0] weak_retire;
  logic       [  NumBanks-1:0] alloc_weak;
  wr_trk_t                     alloc_idx   [NumBanks];
  line_addr_t                  alloc_line  [NumBanks];
  bank_t                       owner       [NumWrTrk];
  logic       [WeakCountW-1:0] slots_out;
  logic       [WeakCountW-1:0] weak_busy;

  for (genvar b = 0; b < NumBanks; b++) begin : g_alloc
    assign alloc_weak[b] = wt.alloc[b].weak_write;
    assign alloc_idx[b]  = wt.alloc_idx[b];
    assign alloc_line[b] = wt.alloc[b].line;
  end

  iny_wb_alloc #(
      .WeakCountW(WeakCountW)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_active      (csr.link_active),
      .weak_write_cap   (csr.ctrl.weak_write_cap),
      .held_write_valid (wt.held_write_valid),
      .held_victim_valid(wt.held_victim_valid),
      .write_want       (wt.write_want),
      .refill_write     (wt.refill_write),
      .refill_victim    (wt.refill_victim),
      .refill_idx       (wt.refill_idx),
      .held_drop        (wt.held_drop),
      .alloc_valid      (wt.alloc_valid),
      .alloc_idx        (alloc_idx),
      .alloc_weak       (alloc_weak),
      .return_valid     (wt.return_valid),
      .return_idx       (wt.return_idx),
      .weak_want        (wt.weak_want),
      .weak_slot_valid  (wt.weak_slot_valid),
      .weak_grant       (wt.weak_grant),
      .weak_recall      (wt.weak_recall),
      .weak_return      (wt.weak_return),
      .weak_retire      (weak_retire),
      .retire           (retire),
      .alloc_hit        (alloc_hit),
      .owner            (owner),
      .held             (held),
      .free             (free),
      .abort            (abort),
      .slots_out        (slots_out),
      .weak_busy        (weak_busy)
  );

  // FIELD READS
  logic              req_rd_valid;
  wr_trk_t           req_rd_idx;
  d2h_req_op_e       req_opcode;
  line_addr_t        req_line;
  logic        [1:0] lane_rd_valid;
  wr_trk_t           lane_rd_idx    [       2];
  port_t             lane_port      [       2];
  burst_t            lane_burst     [       2];
  line_addr_t        lane_line      [       2];
  line_addr_t        answer_line    [       2];

  // ENTRY TABLE
  trk_vec_t          busy;
  trk_vec_t          req_issued;
  trk_vec_t          pull_committed;
  trk_vec_t          data_left;
  trk_vec_t          is_evict;
  trk_vec_t          is_dirty;
  trk_vec_t          complete;
  trk_vec_t          error;
  trk_vec_t          cancelled;
  trk_vec_t          orphaned;
  trk_vec_t          issue_ready;
  trk_vec_t          fwd_ready;
  trk_vec_t          pull_ready;
  uqid_t             pull_uqid      [NumWrTrk];
  uqid_t             fwd_uqid       [NumWrTrk];
  trk_vec_t          issue_take;
  trk_vec_t          fwd_take;
  trk_vec_t          pull_take;
  trk_vec_t          done;
  trk_vec_t          dirty_lost;
  trk_vec_t          timeout_ready;
  trk_vec_t          orphan_take;
  logic        [1:0] answer_log;
  err_class_e        answer_class   [       2];

  iny_wb_entry u_entry (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort          (abort),
      .timeout_tick   (csr.ctrl.timeout_tick),
      .alloc_hit      (alloc_hit),
      .owner          (owner),
      .alloc          (wt.alloc),
      .req_rd_valid   (req_rd_valid),
      .req_rd_idx     (req_rd_idx),
      .req_opcode     (req_opcode),
      .lane_rd_valid  (lane_rd_valid),
      .lane_rd_idx    (lane_rd_idx),
      .lane_port      (lane_port),
      .lane_burst     (lane_burst),
      .snoop_valid    (wt.snoop_valid),
      .snoop_idx      (wt.snoop_idx),
      .snoop_cancel   (wt.snoop_cancel),
      .snoop_take_data(wt.snoop_take_data),
      .snoop_uqid     (wt.snoop_uqid),
      .rsp_valid      (h2d_wt.rsp_valid),
      .rsp_idx        (h2d_wt.rsp_idx),
      .rsp_opcode     (h2d_wt.rsp_opcode),
      .rsp_go_state   (h2d_wt.rsp_go_state),
      .rsp_uqid       (h2d_wt.rsp_uqid),
      .buf_wr_valid   (wtbuf.valid),
      .buf_wr_idx     (wtbuf.idx),
      .busy           (busy),
      .req_issued     (req_issued),
      .pull_committed (pull_committed),
      .data_left      (data_left),
      .is_evict       (is_evict),
      .is_dirty       (is_dirty),
      .complete       (complete),
      .weak_write     (weak_write),
      .error          (error),
      .cancelled      (cancelled),
      .orphaned       (orphaned),
      .issue_ready    (issue_ready),
      .fwd_ready      (fwd_ready),
      .pull_ready     (pull_ready),
      .pull_uqid      (pull_uqid),
      .fwd_uqid       (fwd_uqid),
      .issue_take     (issue_take),
      .fwd_take       (fwd_take),
      .pull_take      (pull_take),
      .done           (done),
      .dirty_lost     (dirty_lost),
      .timeout_ready  (timeout_ready),
      .retire         (retire),
      .orphan_take    (orphan_take),
      .answer_log     (answer_log),
      .answer_class   (answer_class),
      .weak_orphaned  (weak_orphaned)
  );

  // LINES
  wr_trk_lines_t lines;

  iny_wb_lines u_lines (
      .clk            (clk),
      .alloc_hit      (alloc_hit),
      .owner          (owner),
      .alloc_line     (alloc_line),
      .req_rd_valid   (req_rd_valid),
      .req_rd_idx     (req_rd_idx),
      .req_line       (req_line),
      .lane_rd_valid  (lane_rd_valid),
      .lane_rd_idx    (lane_rd_idx),
      .lane_line      (lane_line),
      .answer_rd_valid(answer_log),
      .answer_rd_idx  (h2d_wt.rsp_idx),
      .answer_line    (answer_line),
      .lines          (lines)
  );

  // LINE CAM
  iny_wb_cam u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .lines       (lines),
      .busy        (busy),
      .lookup_valid(wt.lookup_valid),
      .lookup_line (wt.lookup_line),
      .match_valid (wt.match_valid),
      .match_idx   (wt.match_idx)
  );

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

  // CHANGES FOR THE BANKS
  logic          pull_commit;
  logic          pull_sent;
  wr_trk_t       commit_idx;
  logic          issued_valid;
  wr_trk_t       issued_idx;
  logic    [1:0] retire_lane_valid;
  logic          orphan_valid;
  wr_trk_t       orphan_idx;

  assign events.pull = pull_sent;
  assign wt.change = '{
          issue_valid: issued_valid,
          issue_idx: issued_idx,
          commit_valid: pull_commit,
          commit_idx: commit_idx,
          orphan_valid: orphan_valid,
          orphan_idx: orphan_idx,
          retire_valid: retire_lane_valid,
          retire_idx: {lane_rd_idx[1], lane_rd_idx[0]}
      };

  // REQUEST ISSUE AND DATA READS
  // A retirement returns OKAY when it completes without error while the link is active.
  trk_vec_t                 retire_okay;
  logic                     lost_valid;
  line_addr_t               lost_line;
  logic                     lost_take;
  logic     [NumWrCqid-1:0] cqid_free;
  logic     [          1:0] release_valid;
  wr_cqid_t                 release_cqid  [2];

  assign retire_okay = (abort || !csr.link_active) ? '0 : (retire & complete & ~orphaned & ~error);

  iny_wb_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_active   (csr.link_active),
      .req_rd_valid  (req_rd_valid),
      .req_rd_idx    (req_rd_idx),
      .req_opcode    (req_opcode),
      .req_line      (req_line),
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
      .pull_commit   (pull_commit),
      .commit_idx    (commit_idx),
      .issued_valid  (issued_valid),
      .issued_idx    (issued_idx),
      .buf_wr_valid  (wtbuf.valid),
      .buf_wr_idx    (wtbuf.idx),
      .buf_wr_data   (wtbuf.data),
      .buf_wr_byte_en(wtbuf.byte_en),
      .buf_wr_poison (wtbuf.poison),
      .wr_data_valid (d2h.wr_data_valid),
      .wr_data       (d2h.wr_data),
      .wr_data_ready (d2h.wr_data_ready),
      .wr_data_sent  (d2h.wr_data_sent),
      .is_dirty      (is_dirty),
      .is_evict      (is_evict),
      .retire        (retire),
      .retire_okay   (retire_okay),
      .rd_line       (lines[commit_idx]),
      .pull_sent     (pull_sent),
      .lost_valid    (lost_valid),
      .lost_line     (lost_line),
      .lost_take     (lost_take)
  );

  // RETIREMENT, TIMEOUT ANSWERS AND ERRORS
  logic        [1:0] answer_log_drop;

  logic        [1:0] cmpl_valid;
  completion_t       cmpl_out        [2];

  for (genvar lane = 0; lane < 2; lane++) begin : g_cmpl
    assign cmpl.valid[CmplLane+lane] = cmpl_valid[lane];
    assign cmpl.cmpl[CmplLane+lane]  = cmpl_out[lane];
  end

  assign h2d_wt.bind_line     = d2h.req[ReqSrcWb].line;
  assign h2d_wt.release_valid = release_valid;
  assign h2d_wt.release_cqid  = release_cqid;

  iny_wb_retire u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort            (abort),
      .link_active      (csr.link_active),
      .lane_rd_valid    (lane_rd_valid),
      .lane_rd_idx      (lane_rd_idx),
      .lane_line        (lane_line),
      .lane_port        (lane_port),
      .lane_burst       (lane_burst),
      .bind_valid       (h2d_wt.bind_valid),
      .bind_idx         (h2d_wt.bind_idx),
      .bind_cqid        (h2d_wt.bind_cqid),
      .done             (done),
      .dirty_lost       (dirty_lost),
      .timeout_ready    (timeout_ready),
      .bound            (req_issued),
      .orphaned         (orphaned),
      .complete         (complete),
      .error            (error),
      .weak_write       (weak_write),
      .retire           (retire),
      .orphan_take      (orphan_take),
      .weak_retire      (weak_retire),
      .retire_lane_valid(retire_lane_valid),
      .orphan_valid     (orphan_valid),
      .orphan_idx       (orphan_idx),
      .release_valid    (release_valid),
      .release_cqid     (release_cqid),
      .answer_log       (answer_log),
      .answer_class     (answer_class),
      .answer_cqid      (h2d_wt.rsp_cqid),
      .answer_line      (answer_line),
      .answer_log_drop  (answer_log_drop),
      .lost_valid       (lost_valid),
      .lost_line        (lost_line),
      .lost_take        (lost_take),
      .cmpl_valid       (cmpl_valid),
      .cmpl             (cmpl_out),
      .err_valid        (events.err_valid[ErrLane]),
      .err              (events.err[ErrLane])
  );

endmodule
