// Assertions for the fail marks of the replay buffer and the S3 answer of a marked op.
module iny_tag_replay_chk
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // replay entries
    input logic       [ReplayDepth-1:0] valid,
    input logic       [ReplayDepth-1:0] inflight,
    input logic       [ReplayDepth-1:0] fail,
    input parked_op_t                   parked         [ReplayDepth],
    input wait_e                        wait_kind      [ReplayDepth],
    input wait_idx_t                    wait_idx       [ReplayDepth],
    input logic       [ReplayDepth-1:0] mark,
    input logic       [ReplayDepth-1:0] weak_ready_vec,
    input logic       [ReplayDepth-1:0] write_ready_vec,
    input logic                         pick_take,
    input entry_t                       grant_entry,
    input logic                         free_event,
    input entry_t                       free_entry,

    // tracker orphans seen by the bank
    input logic [RdTrkPerBank-1:0] rt_orphaned,
    input logic [    NumWrTrk-1:0] wt_orphaned,
    input logic [   NumClfTrk-1:0] clf_orphaned,

    // S3 leave into the replay buffer
    input leave_e    leave,
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_op_t  leave_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input wait_e     leave_wait,
    input wait_idx_t leave_wait_idx,

    // S3 decision
    input logic      s3_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_op_t  s3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      s3_claim,
    input leave_e    s3_leave,
    input logic      cmpl_valid,
    input logic      cmpl_error,
    input logic      dop_valid,
    input dop_kind_e dop_kind,
    input logic      rt_alloc_valid,
    input logic      wt_alloc_valid,
    input logic      clf_alloc_valid
);

  function automatic logic tracker_orphaned(wait_e kind, wait_idx_t idx);
    unique case (kind)
      WAIT_RT:  return rt_orphaned[rd_trk_t'(idx)];
      WAIT_WT:  return wt_orphaned[wr_trk_t'(idx)];
      WAIT_CLF: return clf_orphaned[clf_trk_t'(idx)];
      default:  return 1'b0;
    endcase
  endfunction

  // MARKED OPS
  // An op that goes as inactive, whether accepted before link activation or marked in replay, fails in S3,
  // takes no tracker and holds no write entry.
  a_inactive_fails :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_op.src == SRC_PORT && s3_op.inactive |->
      s3_leave == LEAVE_DONE && !s3_claim && !rt_alloc_valid && !wt_alloc_valid && !clf_alloc_valid &&
      ((s3_op.kind == LOP_READ) ? (dop_valid && dop_kind == DOP_ERROR_PORT) : (cmpl_valid && cmpl_error)));

  // A marked entry leaves the buffer only as an op that fails.
  a_marked_leaves_failing :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave == LEAVE_DONE && leave_op.replay && fail[leave_op.entry] |-> leave_op.inactive);

  // A mark never reaches an op that is already on its way through the pipeline.
  a_mark_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mark & (inflight | (pick_take ? (ReplayDepth'(1) << grant_entry) : '0))) == '0);

  // A marked write asks for neither a write entry nor a weak slot.
  a_marked_wants_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) (fail & (weak_ready_vec | write_ready_vec)) == '0);

  // An AXI op never parks on a tracker that is orphaned, because its S3 answers it at once.
  a_no_park_on_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(leave == LEAVE_PARK && leave_op.src == SRC_PORT && tracker_orphaned(
      leave_wait, leave_wait_idx
  )));

  // ORPHAN WAKE
  // Checked by line, not through the line groups of the design: when an AXI entry waiting on a tracker sees
  // it orphaned, every AXI entry of its line is marked.
  for (genvar e = 0; e < ReplayDepth; e++) begin : g_entry
    logic orphan_wake;

    assign orphan_wake = valid[e] && !parked[e].snoop && (wait_kind[e] inside {WAIT_RT, WAIT_WT, WAIT_CLF}) &&
        tracker_orphaned(
        wait_kind[e], wait_idx[e]
    );

    for (genvar f = 0; f < ReplayDepth; f++) begin : g_line
      a_line_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          orphan_wake && valid[f] && !parked[f].snoop && (parked[f].line == parked[e].line) &&
          !(free_event && free_entry == entry_t'(f)) |=> fail[f]);
    end

    // AXI ops keep their line order among themselves only, never behind a parked snoop.
    a_chain_on_axi_op :
    assert property (@(posedge clk) disable iff (!rst_n) valid[e] && wait_kind[e] == WAIT_ENTRY |->
        valid[entry_t'(wait_idx[e])] && !parked[entry_t'(wait_idx[e])].snoop &&
        (parked[entry_t'(wait_idx[e])].line == parked[e].line));
  end

endmodule

bind iny_tag_bank iny_tag_replay_chk u_tag_replay_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (u_replay.valid),
    .inflight       (u_replay.inflight),
    .fail           (u_replay.fail),
    .parked         (u_replay.parked),
    .wait_kind      (u_replay.wait_kind),
    .wait_idx       (u_replay.wait_idx),
    .mark           (u_replay.mark),
    .weak_ready_vec (u_replay.weak_ready_vec),
    .write_ready_vec(u_replay.write_ready_vec),
    .pick_take      (u_replay.pick_take),
    .grant_entry    (u_replay.grant_entry),
    .free_event     (u_replay.free_event),
    .free_entry     (u_replay.free_entry),
    .rt_orphaned    (u_replay.rt_orphaned),
    .wt_orphaned    (u_replay.wt_orphaned),
    .clf_orphaned   (u_replay.clf_orphaned),
    .leave          (u_replay.leave),
    .leave_op       (u_replay.leave_op),
    .leave_wait     (u_replay.leave_wait),
    .leave_wait_idx (u_replay.leave_wait_idx),
    .s3_valid       (u_decide.valid),
    .s3_op          (u_decide.op),
    .s3_claim       (u_decide.claim),
    .s3_leave       (u_decide.leave),
    .cmpl_valid     (u_decide.cmpl_valid),
    .cmpl_error     (u_decide.cmpl.error),
    .dop_valid      (u_decide.dop_valid),
    .dop_kind       (u_decide.dop.kind),
    .rt_alloc_valid (u_decide.rt_alloc_valid),
    .wt_alloc_valid (u_decide.wt_alloc_valid),
    .clf_alloc_valid(u_decide.clf_alloc_valid)
);
