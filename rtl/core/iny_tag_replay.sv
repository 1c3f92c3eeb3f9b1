// Replay buffer of one tag bank: parked ops, their wake conditions, the line CAM and the replay pick.
module iny_tag_replay
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S0 pick
    input  logic     tag_block,       // S3 may write the tag half below
    input  logic     tag_block_half,
    input  logic     credit_main,
    input  logic     credit_snoop,
    input  logic     hold_axi,
    output logic     pick_valid,
    output logic     pick_snoop,      // the pick is a woken snoop
    output bank_op_t pick_op,
    input  logic     pick_take,

    // S1 line CAM, result for S2
    input  logic       cam_valid,
    input  line_addr_t cam_line,
    output logic       tail_valid,
    output entry_t     tail_entry,

    // S3 leave
    input leave_e    leave,
    input bank_op_t  leave_op,
    input wait_e     leave_wait,
    input wait_idx_t leave_wait_idx,
    input logic      leave_chain,     // parks behind leave_tail
    input entry_t    leave_tail,

    // wake events
    input logic                       link_active,
    input logic                       rt_retire_valid,
    input rd_trk_t                    rt_retire_idx,
    input logic    [RdTrkPerBank-1:0] rt_orphaned,
    input logic                       rt_free_valid,
    input logic    [    NumWrTrk-1:0] wt_retiring,
    input logic    [    NumWrTrk-1:0] wt_orphaned,
    input logic                       wt_all_busy,
    input logic                       wt_weak_room,
    input logic                       wt_weak_freed,
    input logic    [   NumClfTrk-1:0] clf_retiring,
    input logic    [   NumClfTrk-1:0] clf_orphaned,
    input logic                       clf_all_busy,

    // occupancy
    output entry_count_t free_count,
    output entry_count_t wt_wait_count,

    // entry changes forwarded to younger ops of the line
    output logic   park_tail,   // a new AXI op takes an entry as the line's tail
    output entry_t park_entry,
    output logic   free_event
);

  logic [ReplayDepth-1:0] valid;
  logic [ReplayDepth-1:0] inflight;
  logic [ReplayDepth-1:0] tail;
  logic [ReplayDepth-1:0] weak_write;
  wait_e wait_kind[ReplayDepth];
  wait_idx_t wait_idx[ReplayDepth];
  parked_op_t parked[ReplayDepth];

  logic any_wt_retiring;
  entry_t free_entry;
  logic [ReplayDepth-1:0] wake;
  logic [ReplayDepth-1:0] ready;
  logic [ReplayDepth-1:0] eligible;
  logic [ReplayDepth-1:0] snoop_eligible;
  logic [ReplayDepth-1:0] request;
  logic [ReplayDepth-1:0] grant;
  entry_t grant_entry;
  entry_t alloc_entry;
  logic alloc;
  logic settle;
  wait_e new_wait;
  logic new_weak;
  logic [ReplayDepth-1:0] cam_match;

  assign any_wt_retiring = |wt_retiring;
  assign free_event = (leave == LEAVE_DONE) && leave_op.replay;
  assign free_entry = leave_op.entry;

  // WAKE CONDITIONS
  // An AXI op also wakes while its tracker is orphaned, and its replay then completes with SLVERR. A snoop
  // keeps waiting on an orphaned read tracker, because the late install still comes.
  // An op that found no read tracker free also wakes on the free flag, because allocation can be held with no
  // tracker of the bank busy, and then no retire comes.
  // A weak write waits for a weak slot and then for a write tracker. Woken by any retire, it would replay only to
  // meet the cap again and take S0 slots from reads.
  function automatic logic woken(wait_e kind, wait_idx_t idx, logic is_weak, logic is_snoop);
    logic result;
    unique case (kind)
      WAIT_NONE: result = 1'b1;
      WAIT_RT:
      result = (rt_retire_valid && (rt_retire_idx == rd_trk_t'(idx))) || (!is_snoop && rt_orphaned[rd_trk_t'(idx)]);
      WAIT_WT: result = wt_retiring[wr_trk_t'(idx)] || wt_orphaned[wr_trk_t'(idx)];
      WAIT_CLF: result = clf_retiring[clf_trk_t'(idx)] || clf_orphaned[clf_trk_t'(idx)];
      WAIT_ENTRY: result = free_event && (free_entry == entry_t'(idx));
      WAIT_WT_FREE:
      result = is_weak ? (wt_weak_freed || (wt_weak_room && (any_wt_retiring || !wt_all_busy))) :
          (any_wt_retiring || !wt_all_busy);
      WAIT_RT_FREE: result = rt_retire_valid;
      WAIT_CLF_FREE: result = (clf_retiring != '0) || !clf_all_busy;
      WAIT_RT_ALLOC: result = rt_retire_valid || rt_free_valid;
      default: result = 1'b1;
    endcase
    return result || !link_active;
  endfunction

  // One freed weak slot takes one weak write, so parked weak writes leave one at a time, and only while no weak
  // write of the bank is ready or replaying. Woken together they would all replay and all but one park again.
  logic [ReplayDepth-1:0] weak_waiting;
  logic [ReplayDepth-1:0] weak_moving;
  logic [ReplayDepth-1:0] weak_first;

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_weak
    assign weak_waiting[e] = valid[e] && weak_write[e] && (wait_kind[e] == WAIT_WT_FREE) && woken(
        WAIT_WT_FREE, wait_idx[e], 1'b1, 1'b0
    );
    assign weak_moving[e] = valid[e] && weak_write[e] && (inflight[e] || wait_kind[e] == WAIT_NONE);
  end
  // Round robin, so a weak write parked in a high entry is not passed for ever by later ones.
  logic [ReplayDepth-1:0] weak_request;

  assign weak_request = (weak_moving != '0) ? '0 : weak_waiting;

  iny_rr_arb #(
      .Width(ReplayDepth)
  ) u_weak_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(weak_request),
      .advance(weak_request != '0),
      .grant  (weak_first)
  );

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_wake
    assign wake[e] = valid[e] && (wait_kind[e] != WAIT_NONE) && (
        (weak_write[e] && wait_kind[e] == WAIT_WT_FREE) ? (weak_first[e] || !link_active) :
        woken(
        wait_kind[e], wait_idx[e], weak_write[e], parked[e].snoop
    ));
    assign ready[e] = valid[e] && !inflight[e] && (wait_kind[e] == WAIT_NONE);
  end

  // REPLAY PICK
  for (genvar e = 0; e < ReplayDepth; e++) begin : g_eligible
    logic entry_parity;
    logic credit_ok;
    assign entry_parity = parked[e].line[BankW];
    assign credit_ok = parked[e].snoop ? credit_snoop : (credit_main && !hold_axi);
    assign eligible[e] = ready[e] && credit_ok && !(tag_block && (entry_parity == tag_block_half));
    assign snoop_eligible[e] = eligible[e] && parked[e].snoop;
  end

  // Woken snoops go first and take the snoop slot of S0, so they never queue behind AXI replays.
  assign pick_snoop = (snoop_eligible != '0);
  assign request = pick_snoop ? snoop_eligible : eligible;

  iny_rr_arb #(
      .Width(ReplayDepth)
  ) u_pick_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(pick_take),
      .grant  (grant)
  );

  always_comb begin
    grant_entry = '0;
    for (int e = 0; e < ReplayDepth; e++) begin
      if (grant[e]) grant_entry = entry_t'(e);
    end
  end

  assign pick_valid = |eligible;
  assign pick_op = unpark(parked[grant_entry], grant_entry);

  // ALLOCATION
  always_comb begin
    alloc_entry = '0;
    for (int e = ReplayDepth - 1; e >= 0; e--) begin
      if (!valid[e]) alloc_entry = entry_t'(e);
    end
  end

  assign alloc = (leave == LEAVE_PARK) && !leave_op.replay;
  assign settle = (leave == LEAVE_PARK) && leave_op.replay;
  assign park_tail = alloc && (leave_op.src == SRC_PORT);
  assign park_entry = alloc_entry;

  // An op that parks on an event firing in the same cycle is stored ready.
  assign new_weak = (leave_op.src == SRC_PORT) && (leave_op.kind == LOP_WR_WEAK);
  assign new_wait = ((leave_wait != WAIT_WT_FREE || !new_weak) && woken(
      leave_wait, leave_wait_idx, new_weak, leave_op.src == SRC_SNOOP
  )) ? WAIT_NONE : leave_wait;

  // ENTRY STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      inflight <= '0;
      tail <= '0;
      weak_write <= '0;
      for (int e = 0; e < ReplayDepth; e++) begin
        wait_kind[e] <= WAIT_NONE;
        wait_idx[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < ReplayDepth; e++) begin
        if (wake[e]) wait_kind[e] <= WAIT_NONE;
      end

      if (pick_take) inflight[grant_entry] <= 1'b1;

      if (free_event) begin
        valid[free_entry] <= 1'b0;
        inflight[free_entry] <= 1'b0;
        tail[free_entry] <= 1'b0;
      end

      if (settle) begin
        inflight[leave_op.entry]  <= 1'b0;
        wait_kind[leave_op.entry] <= new_wait;
        wait_idx[leave_op.entry]  <= leave_wait_idx;
      end

      if (alloc) begin
        valid[alloc_entry] <= 1'b1;
        inflight[alloc_entry] <= 1'b0;
        tail[alloc_entry] <= (leave_op.src == SRC_PORT);
        weak_write[alloc_entry] <= new_weak;
        wait_kind[alloc_entry] <= new_wait;
        wait_idx[alloc_entry] <= leave_chain ? wait_idx_t'(leave_tail) : leave_wait_idx;
        if (leave_chain) tail[leave_tail] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) parked[alloc_entry] <= park_of(leave_op);
  end

  // LINE CAM
  // Only the youngest AXI op of a line carries the tail flag, so at most one entry matches.
  for (genvar e = 0; e < ReplayDepth; e++) begin : g_cam
    assign cam_match[e] = valid[e] && tail[e] && !parked[e].snoop && (parked[e].line == cam_line);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
    end else begin
      tail_valid <= cam_valid && (cam_match != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ReplayDepth; e++) begin
      if (cam_match[e]) tail_entry <= entry_t'(e);
    end
  end

  // OCCUPANCY
  always_comb begin
    free_count = '0;
    wt_wait_count = '0;
    for (int e = 0; e < ReplayDepth; e++) begin
      free_count += entry_count_t'(!valid[e]);
      wt_wait_count += entry_count_t'(valid[e] && (wait_kind[e] == WAIT_WT_FREE));
    end
  end

endmodule
