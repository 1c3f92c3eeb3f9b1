// Replay buffer of one tag bank: parked ops, their wake conditions, the line CAM and the replay pick.
module iny_tag_replay
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S0 pick
    input  logic     tag_block,          // S3 may write the tag half below
    input  logic     tag_block_half,
    input  logic     credit_main,
    input  logic     credit_snoop,
    input  logic     hold_axi,
    input  logic     alloc_enable,
    input  logic     write_entry_valid,  // the bank holds a write entry
    input  logic     weak_slot_valid,    // and a weak slot
    output logic     pick_valid,
    output logic     pick_snoop,         // the pick is a woken snoop
    output bank_op_t pick_op,
    input  logic     pick_take,
    output logic     snoop_waiting,      // a woken snoop is ready
    output logic     weak_ready,         // a woken weak write is ready and not picked
    output logic     write_ready,        // a woken write that needs an entry is ready and not picked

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
    input logic      leave_fail,      // parks marked to fail

    // wake events
    input logic                       link_active,
    input logic                       rt_retire_valid,
    input rd_trk_t                    rt_retire_idx,
    input logic    [RdTrkPerBank-1:0] rt_orphaned,
    input logic                       rt_free_valid,
    input logic    [    NumWrTrk-1:0] wt_retiring,
    input logic    [    NumWrTrk-1:0] wt_orphaned,
    input logic                       victim_entry_valid,
    input logic    [   NumClfTrk-1:0] clf_retiring,
    input logic    [   NumClfTrk-1:0] clf_orphaned,
    input logic                       clf_all_busy,

    // occupancy
    output entry_count_t free_count,

    // entry changes forwarded to younger ops of the line
    output logic   park_tail,   // a new AXI op takes an entry as the line's tail
    output entry_t park_entry,
    output logic   free_event
);

  logic [ReplayDepth-1:0] valid;
  logic [ReplayDepth-1:0] inflight;
  logic [ReplayDepth-1:0] tail;
  logic [ReplayDepth-1:0] fail;  // completes with SLVERR at its next S3
  logic [ReplayDepth-1:0] line_group[ReplayDepth];  // the other AXI entries of the line
  wait_e wait_kind[ReplayDepth];
  wait_idx_t wait_idx[ReplayDepth];
  parked_op_t parked[ReplayDepth];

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
  logic [ReplayDepth-1:0] cam_match;

  assign free_event = (leave == LEAVE_DONE) && leave_op.replay;
  assign free_entry = leave_op.entry;

  // WAKE CONDITIONS
  // An AXI op also wakes while its tracker is orphaned. A snoop keeps waiting on an orphaned read tracker,
  // because the late install still comes.
  // An op that found no read tracker free also wakes on the free flag, because allocation can be held with no
  // tracker of the bank busy, and then no retire comes.
  // A victim that found the victim register empty wakes on its refill, which is a level.
  function automatic logic orphan_seen(wait_e kind, wait_idx_t idx, logic is_snoop);
    logic result;
    unique case (kind)
      WAIT_RT:  result = !is_snoop && rt_orphaned[rd_trk_t'(idx)];
      WAIT_WT:  result = wt_orphaned[wr_trk_t'(idx)];
      WAIT_CLF: result = clf_orphaned[clf_trk_t'(idx)];
      default:  result = 1'b0;
    endcase
    return result;
  endfunction

  function automatic logic woken(wait_e kind, wait_idx_t idx, logic is_snoop);
    logic result;
    unique case (kind)
      WAIT_NONE: result = 1'b1;
      WAIT_RT: result = rt_retire_valid && (rt_retire_idx == rd_trk_t'(idx));
      WAIT_WT: result = wt_retiring[wr_trk_t'(idx)];
      WAIT_CLF: result = clf_retiring[clf_trk_t'(idx)];
      WAIT_ENTRY: result = free_event && (free_entry == entry_t'(idx));
      WAIT_WT_FREE: result = victim_entry_valid;
      WAIT_RT_FREE: result = rt_retire_valid;
      WAIT_CLF_FREE: result = (clf_retiring != '0) || !clf_all_busy;
      WAIT_RT_ALLOC: result = rt_retire_valid || rt_free_valid;
      default: result = 1'b1;
    endcase
    return result || orphan_seen(kind, idx, is_snoop) || !link_active;
  endfunction

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_wake
    assign wake[e]  = valid[e] && (wait_kind[e] != WAIT_NONE) && woken(wait_kind[e], wait_idx[e], parked[e].snoop);
    assign ready[e] = valid[e] && !inflight[e] && (wait_kind[e] == WAIT_NONE);
  end

  // FAIL MARKS
  // An AXI op woken by the orphan of its tracker completes with SLVERR at its next S3, whatever a snoop or a
  // late answer does to the tracker before then. Every AXI op of the line parked at that moment is marked in
  // the same cycle, and one that parks later is marked only when its own S3 saw the tracker orphaned.
  logic [ReplayDepth-1:0] orphan_wake;
  logic [ReplayDepth-1:0] mark;

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_orphan
    assign orphan_wake[e] = wake[e] && !parked[e].snoop && orphan_seen(wait_kind[e], wait_idx[e], 1'b0);
  end

  always_comb begin
    mark = orphan_wake;
    for (int e = 0; e < ReplayDepth; e++) begin
      if (orphan_wake[e]) mark = mark | line_group[e];
    end
  end

  // REPLAY PICK
  // A woken write that needs its own write tracker passes the claim check of a new one.
  logic [ReplayDepth-1:0] weak_ready_vec;
  logic [ReplayDepth-1:0] write_ready_vec;
  logic [ReplayDepth-1:0] snoop_ready_vec;

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_eligible
    logic entry_parity;
    logic credit_ok;
    logic needs_entry;
    logic is_weak;
    logic entry_ok;
    assign entry_parity = parked[e].line[BankW];
    assign credit_ok = parked[e].snoop ? credit_snoop : (credit_main && !hold_axi);
    assign is_weak = !parked[e].snoop && !fail[e] && (parked[e].kind == LOP_WR_WEAK);
    assign needs_entry = link_active && !parked[e].snoop && !fail[e] && uncached_write(parked[e].kind, alloc_enable);
    assign entry_ok = !needs_entry || (write_entry_valid && (!is_weak || weak_slot_valid));
    assign eligible[e] = ready[e] && credit_ok && entry_ok && !(tag_block && (entry_parity == tag_block_half));
    assign snoop_eligible[e] = eligible[e] && parked[e].snoop;
    assign weak_ready_vec[e] = ready[e] && is_weak;
    assign write_ready_vec[e] = ready[e] && needs_entry;
    assign snoop_ready_vec[e] = ready[e] && parked[e].snoop;
  end

  assign weak_ready = ((weak_ready_vec & ~(pick_take ? grant : '0)) != '0);
  assign write_ready = ((write_ready_vec & ~(pick_take ? grant : '0)) != '0);
  assign snoop_waiting = (snoop_ready_vec != '0);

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

  // A marked op goes as one that fails without a D2H message, so it claims no write entry or weak slot.
  always_comb begin
    pick_op = unpark(parked[grant_entry], grant_entry);
    pick_op.inactive = fail[grant_entry];
  end

  assign pick_valid = |eligible;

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
  assign new_wait = woken(leave_wait, leave_wait_idx, leave_op.src == SRC_SNOOP) ? WAIT_NONE : leave_wait;

  // ENTRY STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      inflight <= '0;
      tail <= '0;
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
        wait_kind[alloc_entry] <= new_wait;
        wait_idx[alloc_entry] <= leave_chain ? wait_idx_t'(leave_tail) : leave_wait_idx;
        if (leave_chain) tail[leave_tail] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) parked[alloc_entry] <= park_of(leave_op);
  end

  // LINE GROUPS AND MARKS
  // A chained op joins the group of the tail it parks behind. A freed entry leaves every group.
  logic [ReplayDepth-1:0] freed;
  logic [ReplayDepth-1:0] join_group;
  logic [ReplayDepth-1:0] line_group_next[ReplayDepth];

  assign freed = free_event ? (ReplayDepth'(1) << free_entry) : '0;
  assign join_group = (alloc && leave_chain) ? ((line_group[leave_tail] | (ReplayDepth'(1) << leave_tail)) & ~freed) :
      '0;

  always_comb begin
    for (int e = 0; e < ReplayDepth; e++) begin
      line_group_next[e] = line_group[e] & ~freed;
      if (join_group[e]) line_group_next[e][alloc_entry] = 1'b1;
    end
    if (free_event) line_group_next[free_entry] = '0;
    if (alloc) line_group_next[alloc_entry] = join_group;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail <= '0;
      for (int e = 0; e < ReplayDepth; e++) begin
        line_group[e] <= '0;
      end
    end else begin
      fail <= fail | mark;
      if (free_event) fail[free_entry] <= 1'b0;
      if (alloc) fail[alloc_entry] <= leave_fail;
      line_group <= line_group_next;
    end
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
    for (int e = 0; e < ReplayDepth; e++) free_count += entry_count_t'(!valid[e]);
  end

endmodule
