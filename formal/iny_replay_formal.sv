// Proof harness for the replay buffer of one bank: S0 to S3 around it and the entries it holds.
module iny_replay_formal
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S0
    input logic tag_block,
    input logic tag_block_half,
    input logic credit_main,
    input logic credit_snoop,
    input logic hold_axi,
    input logic alloc_enable,
    input logic write_entry_valid,
    input logic weak_slot_valid,
    input logic pick_take,
    input logic new_valid,

    // S1 line CAM
    input logic       cam_valid,
    input line_addr_t cam_line,

    // S3 decision
    input leave_e    new_leave,
    input bank_op_t  new_op,
    input logic      replay_park,
    input wait_e     leave_wait,
    input wait_idx_t leave_wait_idx,

    // wake events
    input logic                       rt_retire_valid,
    input rd_trk_t                    rt_retire_idx,
    input logic                       rt_free_valid,
    input logic    [RdTrkPerBank-1:0] rt_orphaned,
    input logic    [    NumWrTrk-1:0] wt_retiring,
    input logic    [    NumWrTrk-1:0] wt_orphaned,
    input logic                       victim_entry_valid,
    input logic    [   NumClfTrk-1:0] clf_retiring,
    input logic    [   NumClfTrk-1:0] clf_orphaned,
    input logic                       clf_all_busy
);

  localparam int unsigned Stages = 3;  // S1 to S3
  localparam int unsigned CountW = $clog2(ReplayDepth + 1);

  // PIPELINE S1 TO S3
  logic     [Stages-1:0] stage_valid;
  logic     [Stages-1:0] stage_replay;
  bank_op_t              stage_op     [Stages];
  logic                  pick_valid;
  logic                  pick_snoop;
  bank_op_t              pick_op;
  leave_e                leave;
  bank_op_t              leave_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      stage_replay <= '0;
    end else begin
      stage_valid  <= {stage_valid[Stages-2:0], pick_take || new_valid};
      stage_replay <= {stage_replay[Stages-2:0], pick_take};
    end
  end

  always_ff @(posedge clk) begin
    stage_op[0] <= pick_op;
    for (int s = 1; s < Stages; s++) stage_op[s] <= stage_op[s-1];
  end

  always_comb begin
    if (stage_valid[Stages-1] && stage_replay[Stages-1]) begin
      leave_op = stage_op[Stages-1];
      leave = replay_park ? LEAVE_PARK : LEAVE_DONE;
    end else if (stage_valid[Stages-1]) begin
      leave_op = new_op;
      leave_op.replay = 1'b0;
      leave = new_leave;
    end else begin
      leave_op = new_op;
      leave_op.replay = 1'b0;
      leave = LEAVE_NONE;
    end
  end

  // UNIT UNDER PROOF
  logic         tail_valid;
  entry_t       tail_entry;
  entry_count_t free_count;

  iny_tag_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .tag_block         (tag_block),
      .tag_block_half    (tag_block_half),
      .credit_main       (credit_main),
      .credit_snoop      (credit_snoop),
      .hold_axi          (hold_axi),
      .alloc_enable      (alloc_enable),
      .write_entry_valid (write_entry_valid),
      .weak_slot_valid   (weak_slot_valid),
      .pick_valid        (pick_valid),
      .pick_snoop        (pick_snoop),
      .pick_op           (pick_op),
      .pick_take         (pick_take),
      .snoop_waiting     (),
      .weak_ready        (),
      .write_ready       (),
      .cam_valid         (cam_valid),
      .cam_line          (cam_line),
      .tail_valid        (tail_valid),
      .tail_entry        (tail_entry),
      .leave             (leave),
      .leave_op          (leave_op),
      .leave_wait        (leave_wait),
      .leave_wait_idx    (leave_wait_idx),
      .leave_chain       (1'b0),
      .leave_tail        ('0),
      .leave_fail        (1'b0),
      .link_active       (1'b1),
      .rt_retire_valid   (rt_retire_valid),
      .rt_retire_idx     (rt_retire_idx),
      .rt_free_valid     (rt_free_valid),
      .rt_orphaned       (rt_orphaned),
      .wt_retiring       (wt_retiring),
      .wt_orphaned       (wt_orphaned),
      .victim_entry_valid(victim_entry_valid),
      .clf_retiring      (clf_retiring),
      .clf_orphaned      (clf_orphaned),
      .clf_all_busy      (clf_all_busy),
      .free_count        (free_count),
      .park_tail         (),
      .park_entry        (),
      .free_event        ()
  );

  // OBSERVED EVENTS
  logic started = 1'b0;  // proof start only, the unit itself is reset
  logic live;
  logic write;
  logic release_entry;
  logic settle;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign live = started && rst_n;
  assign write = (leave == LEAVE_PARK) && !leave_op.replay;
  assign release_entry = (leave == LEAVE_DONE) && leave_op.replay;
  assign settle = (leave == LEAVE_PARK) && leave_op.replay;

  // ENTRY HISTORY
  // Entries written and not yet released, and entries picked and not yet back at S3.
  logic [ReplayDepth-1:0] out;
  logic [     CountW-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out        <= '0;
      held_count <= '0;
    end else begin
      if (pick_take) out[pick_op.entry] <= 1'b1;
      if (release_entry || settle) out[leave_op.entry] <= 1'b0;
      held_count <= held_count + CountW'(write) - CountW'(release_entry);
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!started) begin
      // Reset, clock and reset
      reset_first : assume (!rst_n);
    end
    if (started) begin
      // Reset and link recovery: the proof runs inside one link-active period
      link_stays_up : assume (rst_n);
    end
    if (live) begin
      // Bank pipeline, S0: the replay pick is taken only when offered, and one op enters S1 a cycle
      take_offered : assume (!pick_take || pick_valid);
      one_issue : assume (!(pick_take && new_valid));
      // Replay buffer: a new op parks only while an entry is free for it (admission rule)
      park_room : assume (!write || (held_count < CountW'(ReplayDepth)));
      // Replay buffer: only port ops and snoops park, and the lines are kept to a few sets
      new_line_range : assume (new_op.line[LineAddrW-1:4] == '0);
      new_src_parks : assume ((new_op.src == SRC_PORT) || (new_op.src == SRC_SNOOP));
    end
  end

  // PROPERTIES
`ifdef INY_PROVE_REPLAY
  always_comb begin
    if (live) begin
      replay_count : assert (32'(free_count) + 32'(held_count) == ReplayDepth);
    end
    if (live && pick_take) begin
      replay_pick_once : assert (!out[pick_op.entry]);
    end
    if (live && (release_entry || settle)) begin
      replay_leave_picked : assert (out[leave_op.entry]);
    end
  end
`endif

`ifdef INY_COVER
  always_comb begin
    if (live) begin
      cover_full : cover (free_count == '0);
      cover_settle : cover (settle);
    end
  end
`endif

endmodule
