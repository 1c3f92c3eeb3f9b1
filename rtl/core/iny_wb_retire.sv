// Write-tracker retirement and timeout answers, completions, CQID return and error events.
module iny_wb_retire
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,  // registered link abort
    input logic link_active,

    // fields of the lane picks, read from the entry table and the CAM, and the CQID written at binding
    output logic       [1:0] lane_rd_valid,
    output wr_trk_t          lane_rd_idx  [2],
    input  line_addr_t       lane_line    [2],
    input  port_t            lane_port    [2],
    input  burst_t           lane_burst   [2],
    input  logic             bind_valid,
    input  wr_trk_t          bind_idx,
    input  wr_cqid_t         bind_cqid,

    // tracker state
    input  logic [NumWrTrk-1:0] done,
    input  logic [NumWrTrk-1:0] dirty_lost,
    input  logic [NumWrTrk-1:0] timeout_ready,  // timed out and still waiting for the host
    input  logic [NumWrTrk-1:0] bound,
    input  logic [NumWrTrk-1:0] orphaned,
    input  logic [NumWrTrk-1:0] complete,
    input  logic [NumWrTrk-1:0] error,
    input  logic [NumWrTrk-1:0] weak_write,
    output logic [NumWrTrk-1:0] retire,
    output logic [NumWrTrk-1:0] orphan_take,
    output logic [         1:0] weak_retire,

    // changes for the bank S3
    output logic    [1:0] retire_lane_valid,  // lane l retires tracker lane_rd_idx[l] in this cycle
    output logic          orphan_valid,       // registered: the orphan_take of the cycle before
    output wr_trk_t       orphan_idx,

    // CQID return
    output logic     [1:0] release_valid,
    output wr_cqid_t       release_cqid [2],

    // host answers to log
    input  logic       [1:0] answer_log,
    input  err_class_e       answer_class   [2],
    input  wr_cqid_t         answer_cqid    [2],
    input  line_addr_t       answer_line    [2],
    output logic       [1:0] answer_log_drop,

    // committed pull data discarded by recovery
    input  logic       lost_valid,
    input  line_addr_t lost_line,
    output logic       lost_take,

    // completions and error events
    output logic        [1:0] cmpl_valid,
    output completion_t       cmpl      [2],
    output logic              err_valid,
    output err_event_t        err
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneTrk = NumWrTrk / NumLanes;
  localparam int unsigned LaneTrkW = $clog2(LaneTrk);
  localparam int unsigned ErrDepth = 16;
  localparam int unsigned ErrPtrW = $clog2(ErrDepth);
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);
  localparam int unsigned ErrPushes = 5;  // two answer lanes, two retire lanes, discarded pull data
  localparam int unsigned LostPush = 2 * NumLanes;
  localparam int unsigned StageCountW = $clog2(ErrPushes + 1);
  localparam int unsigned ErrReserve = NumLanes + 2 * ErrPushes;

  typedef logic [NumWrTrk-1:0] trk_vec_t;
  typedef logic [NumWrCqid-1:0] cqid_vec_t;
  typedef logic [LaneTrk-1:0] lane_vec_t;
  typedef logic [LaneTrkW-1:0] lane_slot_t;

  if (NumWrTrk % NumLanes != 0) begin : g_bad_size
    $error("iny_wb_retire needs an even number of write trackers");
  end

  // Lane l serves the trackers whose index is l modulo two.
  function automatic lane_vec_t lane_bits(logic [NumWrTrk-1:0] vec, int lane);
    lane_vec_t bits;
    for (int i = 0; i < LaneTrk; i++) begin
      bits[i] = vec[NumLanes*i+lane];
    end
    return bits;
  endfunction

  function automatic lane_slot_t onehot_slot(lane_vec_t onehot);
    lane_slot_t slot;
    slot = '0;
    for (int i = 0; i < LaneTrk; i++) begin
      if (onehot[i]) slot = slot | lane_slot_t'(i);
    end
    return slot;
  endfunction

  // TIMEOUT ORDER
  // The timeouts of one tick are taken lowest bound CQID first, then those of trackers that were not
  // bound when they timed out, so their TIMEOUT events reach the error queue in that order. A table
  // written at binding gives the tracker of each CQID, and the due vectors are registered from the
  // ready flags. A tracker bound after its timeout counts as unbound and logs ID 4095.
  wr_trk_t   cqid_trk      [NumWrCqid];
  cqid_vec_t cqid_held;
  trk_vec_t  late_bound;
  trk_vec_t  ready_bound;
  trk_vec_t  ready_unbound;
  cqid_vec_t due_bound;
  trk_vec_t  due_unbound;

  always_ff @(posedge clk) begin
    if (bind_valid) cqid_trk[bind_cqid] <= bind_idx;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cqid_held  <= '0;
      late_bound <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (release_valid[lane]) cqid_held[release_cqid[lane]] <= 1'b0;
      end
      if (bind_valid) cqid_held[bind_cqid] <= 1'b1;
      late_bound <= (late_bound | (bind_valid ? trk_vec_t'(1) << bind_idx : '0)) & timeout_ready;
    end
  end

  // A ready flag falls a cycle after the orphan take, so the take masks it here.
  assign ready_bound   = timeout_ready & ~orphan_take & bound & ~late_bound;
  assign ready_unbound = timeout_ready & ~orphan_take & ~(bound & ~late_bound);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_bound   <= '0;
      due_unbound <= '0;
    end else begin
      for (int c = 0; c < NumWrCqid; c++) begin
        due_bound[c] <= cqid_held[c] && ready_bound[cqid_trk[c]];
      end
      due_unbound <= ready_unbound;
    end
  end

  // CANDIDATE
  // One timeout at a time is offered to its lane. The due vectors still hold the candidate and the
  // timeout taken in the cycle before, so both are masked out of the next pick. A candidate whose
  // tracker got its answer meanwhile is dropped.
  logic                     cand_valid;
  logic                     cand_bound;
  wr_cqid_t                 cand_cqid;
  wr_trk_t                  cand_trk;
  trk_vec_t                 cand_vec;
  logic                     cand_live;
  logic                     cand_taken;
  logic                     last_valid;
  logic                     last_bound;
  wr_cqid_t                 last_cqid;
  wr_trk_t                  last_trk;
  cqid_vec_t                bound_open;
  trk_vec_t                 unbound_open;
  logic                     next_valid;
  logic                     next_bound;
  wr_cqid_t                 next_cqid;
  wr_trk_t                  next_unbound_trk;
  wr_trk_t                  next_trk;
  logic      [NumLanes-1:0] lane_take_timeout;

  always_comb begin
    bound_open   = due_bound;
    unbound_open = due_unbound;
    if (cand_valid && cand_bound) bound_open[cand_cqid] = 1'b0;
    if (cand_valid && !cand_bound) unbound_open[cand_trk] = 1'b0;
    if (last_valid && last_bound) bound_open[last_cqid] = 1'b0;
    if (last_valid && !last_bound) unbound_open[last_trk] = 1'b0;

    next_cqid = '0;
    for (int c = NumWrCqid - 1; c >= 0; c--) begin
      if (bound_open[c]) next_cqid = wr_cqid_t'(c);
    end
    next_unbound_trk = '0;
    for (int i = NumWrTrk - 1; i >= 0; i--) begin
      if (unbound_open[i]) next_unbound_trk = wr_trk_t'(i);
    end
    next_bound = (bound_open != '0);
    next_valid = next_bound || (unbound_open != '0);
    next_trk   = next_bound ? cqid_trk[next_cqid] : next_unbound_trk;
  end

  assign cand_vec   = cand_valid ? (trk_vec_t'(1) << cand_trk) : '0;
  assign cand_live  = ((cand_vec & timeout_ready) != '0);
  assign cand_taken = (lane_take_timeout != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      last_valid <= 1'b0;
    end else begin
      last_valid <= cand_taken;
      if (!cand_live || cand_taken) cand_valid <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    last_bound <= cand_bound;
    last_cqid  <= cand_cqid;
    last_trk   <= cand_trk;
    if (!cand_live || cand_taken) begin
      cand_bound <= next_bound;
      cand_cqid  <= next_cqid;
      cand_trk   <= next_trk;
    end
  end

  // RETIRE LANES
  // A lane either retires a tracker or answers the AXI write of a timed-out one. The candidate
  // timeout goes first unless its lane took a timeout in the cycle before and a retirement waits,
  // so neither starves the other. Timeouts and the dirty-lost retirements of an abort wait for room
  // in the error queue. The picks see registered state only, and a tracker picked in the cycle
  // before is left out, because it is still busy while its pick is registered.
  trk_vec_t                 picked;
  trk_vec_t                 retire_req;
  trk_vec_t                 timeout_offer;
  logic                     err_room_retire;
  logic                     err_room_answer;
  lane_vec_t                retire_gnt        [NumLanes];
  lane_vec_t                lane_gnt          [NumLanes];
  logic      [NumLanes-1:0] lane_offer;
  logic      [NumLanes-1:0] lane_retire_wait;
  logic      [NumLanes-1:0] lane_timeout_last;
  logic      [NumLanes-1:0] lane_valid;
  logic      [NumLanes-1:0] lane_retire;
  logic      [NumLanes-1:0] lane_push;
  trk_vec_t                 retire_pick;
  trk_vec_t                 timeout_pick;

  assign picked = retire | orphan_take;
  assign retire_req = done & ~picked & ~({NumWrTrk{abort && !err_room_retire}} & dirty_lost);
  assign timeout_offer = (abort || !err_room_retire) ? '0 : (cand_vec & timeout_ready);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    iny_rr_arb #(
        .Width(LaneTrk)
    ) u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(lane_bits(retire_req, lane)),
        .advance(!lane_take_timeout[lane]),
        .grant  (retire_gnt[lane])
    );

    assign lane_offer[lane] = (lane_bits(timeout_offer, lane) != '0);
    assign lane_retire_wait[lane] = (lane_bits(retire_req, lane) != '0);
    assign lane_timeout_last[lane] = (lane_bits(orphan_take, lane) != '0);
    assign lane_take_timeout[lane] = lane_offer[lane] && (!lane_timeout_last[lane] || !lane_retire_wait[lane]);
    assign lane_gnt[lane] = lane_take_timeout[lane] ? lane_bits(timeout_offer, lane) : retire_gnt[lane];
    assign lane_valid[lane] = (lane_gnt[lane] != '0);
    assign lane_retire[lane] = lane_valid[lane] && !lane_take_timeout[lane];
    assign lane_push[lane] = lane_take_timeout[lane] || (lane_retire[lane] && abort);

    for (genvar i = 0; i < LaneTrk; i++) begin : g_slot
      assign retire_pick[NumLanes*i+lane]  = lane_gnt[lane][i] && !lane_take_timeout[lane];
      assign timeout_pick[NumLanes*i+lane] = lane_gnt[lane][i] && lane_take_timeout[lane];
    end
  end

  // PICK REGISTER
  // The tracker retires or is orphaned in the cycle after its pick, so the banks read the retiring
  // vector straight from flops. A timeout logs the CQID only of a tracker bound at its tick, and a
  // retirement logs DIRTY_LOST only when it was picked during the abort.
  lane_slot_t                pick_slot     [NumLanes];
  logic       [NumLanes-1:0] pick_push;
  logic       [NumLanes-1:0] pick_tag_cqid;
  logic       [NumLanes-1:0] pick_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire      <= '0;
      orphan_take <= '0;
      pick_push   <= '0;
    end else begin
      retire      <= retire_pick;
      orphan_take <= timeout_pick;
      pick_push   <= lane_push;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      pick_slot[lane] <= onehot_slot(lane_gnt[lane]);
      pick_tag_cqid[lane] <= cand_bound;
      pick_abort[lane] <= abort;
    end
  end

  // Discarded pull data is taken with the room of the retire lanes and follows their timing.
  logic       lost_push;
  line_addr_t lost_push_line;

  assign lost_take = lost_valid && err_room_retire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_push <= 1'b0;
    end else begin
      lost_push <= lost_take;
    end
  end

  always_ff @(posedge clk) begin
    lost_push_line <= lost_line;
  end

  // The banks read the retiring tracker of each lane by index, and the orphaned one a cycle later.
  logic [NumLanes-1:0] pick_retire_q;
  logic [NumLanes-1:0] pick_timeout_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_retire_q  <= '0;
      pick_timeout_q <= '0;
      orphan_valid   <= 1'b0;
    end else begin
      pick_retire_q  <= lane_retire;
      pick_timeout_q <= lane_take_timeout;
      orphan_valid   <= (pick_timeout_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    orphan_idx <= pick_timeout_q[1] ? lane_rd_idx[1] : lane_rd_idx[0];
  end

  assign retire_lane_valid = pick_retire_q;

  // flags of the registered pick
  lane_vec_t                lane_pick       [NumLanes];
  logic      [NumLanes-1:0] pick_valid;
  logic      [NumLanes-1:0] pick_retire;
  logic      [NumLanes-1:0] pick_timeout;
  logic      [NumLanes-1:0] pick_complete;
  logic      [NumLanes-1:0] pick_orphaned;
  logic      [NumLanes-1:0] pick_error;
  logic      [NumLanes-1:0] pick_weak;
  logic      [NumLanes-1:0] pick_bound;
  logic      [NumLanes-1:0] pick_dirty_lost;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pick
    assign lane_pick[lane]       = lane_bits(retire | orphan_take, lane);
    assign pick_valid[lane]      = (lane_pick[lane] != '0);
    assign pick_retire[lane]     = (lane_bits(retire, lane) != '0);
    assign pick_timeout[lane]    = (lane_bits(orphan_take, lane) != '0);
    assign pick_complete[lane]   = ((lane_pick[lane] & lane_bits(complete, lane)) != '0);
    assign pick_orphaned[lane]   = ((lane_pick[lane] & lane_bits(orphaned, lane)) != '0);
    assign pick_error[lane]      = ((lane_pick[lane] & lane_bits(error, lane)) != '0);
    assign pick_weak[lane]       = ((lane_pick[lane] & lane_bits(weak_write, lane)) != '0);
    assign pick_bound[lane]      = ((lane_pick[lane] & lane_bits(bound, lane)) != '0);
    assign pick_dirty_lost[lane] = ((lane_pick[lane] & lane_bits(dirty_lost, lane)) != '0);
    assign weak_retire[lane]     = pick_retire[lane] && pick_weak[lane];
  end

  // LANE FIELDS
  // Read in the retire cycle and used one cycle later, when the completion and the error event go
  // out. The bound CQID is kept in a copy per lane.
  wr_cqid_t lane_cqid[NumLanes];

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_fields
    assign lane_rd_valid[lane] = pick_valid[lane];
    assign lane_rd_idx[lane]   = wr_trk_t'({pick_slot[lane], 1'(lane)});

    // A timeout picked before its tracker was bound uses no CQID, so the read may meet the write.
    iny_rf_1r1w #(
        .Depth(LaneTrk),
        .Width(WrCqidW)
    ) u_cqid (
        .clk    (clk),
        .rd_en  (pick_valid[lane]),
        .rd_addr(pick_slot[lane]),
        .rd_data(lane_cqid[lane]),
        .wr_en  (bind_valid && (bind_idx[0] == 1'(lane))),
        .wr_addr(lane_slot_t'(bind_idx >> 1)),
        .wr_data(bind_cqid),
        .wr_mask({WrCqidW{1'b1}})
    );
  end

  // COMPLETIONS AND CQID RETURN
  // An orphan retires without a completion because its timeout already answered the write. The abort
  // is registered, so a retirement in the first cycle of recovery takes its error from the live link
  // state.
  logic [NumLanes-1:0] cmpl_valid_q;
  logic [NumLanes-1:0] release_q;
  logic [NumLanes-1:0] cmpl_error_q;
  logic [NumLanes-1:0] cmpl_weak_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmpl_valid_q <= '0;
      release_q    <= '0;
    end else begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        cmpl_valid_q[lane] <= pick_valid[lane] && pick_complete[lane] && (pick_timeout[lane] || !pick_orphaned[lane]);
        release_q[lane] <= pick_retire[lane] && pick_bound[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      cmpl_error_q[lane] <= pick_error[lane] || abort || !link_active || pick_timeout[lane];
      cmpl_weak_q[lane]  <= pick_weak[lane];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_cmpl
    assign cmpl_valid[lane]      = cmpl_valid_q[lane];
    assign cmpl[lane].port       = lane_port[lane];
    assign cmpl[lane].burst      = lane_burst[lane];
    assign cmpl[lane].error      = cmpl_error_q[lane];
    assign cmpl[lane].weak_write = cmpl_weak_q[lane];
    assign release_valid[lane]   = release_q[lane];
    assign release_cqid[lane]    = lane_cqid[lane];
  end

  // EVENT STAGE
  // Events wait one cycle here for their line, which the CAM reads at the retirement or the answer.
  // Room is checked against the queue and this stage together, so a staged event always finds a slot.
  // A dirty-lost event belongs to a retirement picked during the abort.
  logic [ErrPushes-1:0] stage_push;
  err_class_e stage_class[ErrPushes];
  cqid_t stage_tag[ErrPushes];
  logic [ErrPushes-1:0] stage_tag_cqid;  // tag is the CQID read with the lane fields
  logic [StageCountW-1:0] stage_count;
  logic [ErrCountW-1:0] err_count;
  logic [ErrPushes-1:0] stage_next;
  line_addr_t stage_lost_line;

  assign stage_count = StageCountW'($countones(stage_push));
  assign err_room_answer = ((err_count + ErrCountW'(stage_count)) <= ErrCountW'(ErrDepth - 2));
  assign answer_log_drop = answer_log & ~{NumLanes{err_room_answer}};

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_next[lane] = answer_log[lane] && err_room_answer;
      stage_next[NumLanes+lane] = pick_timeout[lane] ||
          (pick_retire[lane] && pick_abort[lane] && pick_dirty_lost[lane]);
    end
    stage_next[LostPush] = lost_push;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_push <= '0;
    end else begin
      stage_push <= stage_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_class[lane]             <= answer_class[lane];
      stage_tag[lane]               <= wr_cqid(answer_cqid[lane]);
      stage_tag_cqid[lane]          <= 1'b0;
      stage_class[NumLanes+lane]    <= pick_timeout[lane] ? ERR_TIMEOUT : ERR_DIRTY_LOST;
      stage_tag[NumLanes+lane]      <= pick_timeout[lane] ? cqid_t'(ErrTagNoCqid) : '0;
      stage_tag_cqid[NumLanes+lane] <= pick_timeout[lane] && pick_tag_cqid[lane];
    end
    stage_class[LostPush]    <= ERR_DIRTY_LOST;
    stage_tag[LostPush]      <= '0;
    stage_tag_cqid[LostPush] <= 1'b0;
    stage_lost_line          <= lost_push_line;
  end

  // ERROR QUEUE
  // Up to four events a cycle go into a small queue that drains one a cycle. Answers are dropped
  // from the log only when the host keeps sending illegal answers faster than that.
  err_event_t               err_slots  [ ErrDepth];
  err_event_t               stage_event[ErrPushes];
  logic       [ErrPtrW-1:0] err_rd_ptr;
  logic       [ErrPtrW-1:0] err_wr_ptr;
  logic                     err_pop;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      stage_event[lane] = '{stage_class[lane], stage_tag[lane], answer_line[lane]};
      stage_event[NumLanes+lane] = '{
          stage_class[NumLanes+lane],
          stage_tag_cqid[NumLanes+lane] ? wr_cqid(lane_cqid[lane]) : stage_tag[NumLanes+lane],
          lane_line[lane]
      };
    end
    stage_event[LostPush] = '{stage_class[LostPush], stage_tag[LostPush], stage_lost_line};
  end

  assign err_pop = (err_count != '0);

  // A pick or a lost take pushes its event two cycles after the room it saw was registered. The
  // room counts the events of the registered picks and lost takes and reserves the answers of the
  // current cycle and every push of the two cycles after it.
  logic [ErrCountW-1:0] err_count_next;
  logic [ErrCountW-1:0] err_count_held;

  assign err_count_next = err_count + ErrCountW'(stage_count) - ErrCountW'(err_pop);
  assign err_count_held = err_count_next + ErrCountW'($countones(pick_push)) + ErrCountW'(lost_push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_rd_ptr      <= '0;
      err_wr_ptr      <= '0;
      err_count       <= '0;
      err_room_retire <= 1'b1;
    end else begin
      err_rd_ptr      <= err_rd_ptr + ErrPtrW'(err_pop);
      err_wr_ptr      <= err_wr_ptr + ErrPtrW'(stage_count);
      err_count       <= err_count_next;
      err_room_retire <= (err_count_held <= ErrCountW'(ErrDepth - ErrReserve));
    end
  end

  always_ff @(posedge clk) begin
    logic [ErrPtrW-1:0] slot;
    slot = err_wr_ptr;
    for (int k = 0; k < ErrPushes; k++) begin
      if (stage_push[k]) begin
        err_slots[slot] <= stage_event[k];
        slot = slot + 1'b1;
      end
    end
  end

  assign err_valid = err_pop;
  assign err = err_slots[err_rd_ptr];

endmodule
