// Assertions for every tag bank.
module iny_tag_chk
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S0
    input logic    [NumOpLanes-1:0] port_valid,
    input logic    [NumOpLanes-1:0] port_ready,
    input logic                     rt_install_valid,
    input logic                     rt_install_ready,
    input logic                     snp_op_valid,
    input logic                     snp_op_ready,
    input logic                     snp_tag_wait,   // the offered snoop's tag half is written this cycle
    input logic                     maint_op_valid,
    input logic                     maint_op_ready,
    input logic    [           6:0] takes,
    input credit_t                  credits,

    // pipeline
    input logic s1_valid,
    input logic s2_valid,
    input logic s3_valid,
    input set_t s1_set,
    input set_t s2_set,
    input set_t s3_set,
    input logic s1_maint,
    input logic s2_maint,
    input logic s3_takes_credit,
    input logic dop_valid,
    input logic tag_read_even,
    input logic tag_write_even,
    input logic tag_read_odd,
    input logic tag_write_odd,

    // trackers
    input logic                        rt_alloc_valid,
    input logic                        rt_free_valid,
    input logic                        wt_alloc_valid,
    input wr_trk_t                     wt_alloc_idx,
    input logic     [RdTrkPerBank-1:0] rt_busy,
    input logic     [RdTrkPerBank-1:0] rt_orphaned,
    input logic     [    NumWrTrk-1:0] wt_busy,
    input logic     [    NumWrTrk-1:0] wt_orphaned,
    input logic     [   NumClfTrk-1:0] clf_busy,
    input logic     [   NumClfTrk-1:0] clf_orphaned,
    input logic                        clf_alloc_valid,
    input logic                        clf_gnt,
    input logic     [    NumWrTrk-1:0] wt_retiring,
    input logic     [   NumClfTrk-1:0] clf_retiring,
    input logic                        s3_wt_match,      // match the decision uses
    input wr_trk_t                     s3_wt_idx,
    input logic                        s3_clf_match,
    input clf_trk_t                    s3_clf_idx,

    // held write entries and weak slot
    input logic    write_entry_valid,
    input logic    victim_entry_valid,
    input logic    weak_slot_valid,
    input logic    refill_write,
    input logic    refill_victim,
    input logic    held_drop,
    input logic    claim_write,
    input logic    claim_slot,
    input logic    s3_claim,
    input logic    s3_use_claim,
    input wr_trk_t s3_claim_idx,
    input logic    victim_take,
    input logic    return_valid,
    input logic    claim_missing,
    input logic    s3_own_write,      // the op in S3 is an ownership write
    input logic    alloc_enable,      // CTRL.ALLOC_EN as the bank sees it
    input logic    weak_want,
    input logic    write_want,
    input logic    weak_grant,
    input logic    recall_seen,     // weak_recall now or pending

    // snoop classes
    input logic take_snoop,
    input logic take_replay_snoop,
    input logic snoop_ok,
    input logic woken_due,

    // whole-cache flush
    input logic flush_hold,
    input logic cache_flushed_pending,
    input logic s3_port,

    // replay buffer
    input logic                           s3_snoop,
    input leave_e                         leave,
    input wait_e                          leave_wait,
    /* verilator lint_off UNUSEDSIGNAL */
    // Wide enough for every wait kind, while a tracker index uses the low bits only.
    input wait_idx_t                      leave_wait_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           replay_alloc,
    input entry_count_t                   free_count,
    input logic         [ReplayDepth-1:0] replay_valid,
    input parked_op_t                     replay_parked    [ReplayDepth],
    input wait_e                          replay_wait      [ReplayDepth],
    input logic                           replay_free,
    input entry_t                         replay_free_entry,
    input logic                           s3_new_port,
    input logic                           s3_inactive,
    input line_addr_t                     s3_line,
    input logic                           rt_retire_valid,
    input rd_trk_t                        rt_retire_idx,
    input logic         [ReplayDepth-1:0] cam_match,
    input logic         [ReplayDepth-1:0] snoop_eligible,
    input logic                           axi_replay_take,

    // recovery sweep
    input logic redo_push,
    input logic redo_full,
    input logic sweep_lost,
    input logic link_active
);

  // ARBITRATION
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(takes));

  a_port_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (port_ready & ~port_valid) == '0);

  a_port_ready_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_ready));

  a_install_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rt_install_ready |-> rt_install_valid);

  a_snoop_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) snp_op_ready |-> snp_op_valid);

  a_maint_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) maint_op_ready |-> maint_op_valid);

  // TAG-HALF WAIT OF A SNOOP
  // The specification allows a snoop three cycles of waiting for the tag-array half of its set.
  logic [2:0] snoop_tag_waits;

  always_ff @(posedge clk) begin
    if (!rst_n || !snp_op_valid || snp_op_ready) begin
      snoop_tag_waits <= '0;
    end else if (snp_tag_wait && snoop_tag_waits != '1) begin
      snoop_tag_waits <= snoop_tag_waits + 1'b1;
    end
  end

  a_snoop_tag_wait :
  assert property (@(posedge clk) disable iff (!rst_n) snp_op_valid && snp_tag_wait |-> snoop_tag_waits < 3'd3);

  // SET HAZARD
  // Only maintenance ops still wait for their set to leave S1 to S3, so nothing older of the set is in flight.
  a_maint_hazard_12 :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_valid && s1_maint && s2_valid) |-> (s1_set != s2_set));

  a_maint_hazard_13 :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_valid && s1_maint && s3_valid) |-> (s1_set != s3_set));

  a_maint_hazard_23 :
  assert property (@(posedge clk) disable iff (!rst_n) (s2_valid && s2_maint && s3_valid) |-> (s2_set != s3_set));

  // ARRAY PORTS
  a_tag_port_even :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_read_even && tag_write_even));

  a_tag_port_odd :
  assert property (@(posedge clk) disable iff (!rst_n) !(tag_read_odd && tag_write_odd));

  // DATA-QUEUE CREDITS
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= credit_t'(DataQueueDepth));

  a_push_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dop_valid |-> s3_takes_credit);

  // TRACKER ALLOCATION
  a_rt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) rt_alloc_valid |-> rt_free_valid);

  // HELD WRITE ENTRIES
  // A claim empties a valid register, and a refill lands only in an empty one.
  a_claim_held :
  assert property (@(posedge clk) disable iff (!rst_n) claim_write |-> write_entry_valid);

  a_claim_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) claim_slot |-> claim_write && weak_slot_valid);

  // Once a recall is seen the slot goes back, so a lowered cap holds for every later issue.
  a_no_claim_on_recall :
  assert property (@(posedge clk) disable iff (!rst_n) claim_slot |-> !recall_seen);

  // A write entry is refilled only for a write that waits for it.
  a_refill_write_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) refill_write && !held_drop |-> write_want);

  a_refill_write_empty :
  assert property (@(posedge clk) disable iff (!rst_n) refill_write && !held_drop |-> !write_entry_valid);

  a_refill_victim_empty :
  assert property (@(posedge clk) disable iff (!rst_n) refill_victim && !held_drop |-> !victim_entry_valid);

  a_refill_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(refill_write && refill_victim));

  a_weak_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) weak_grant |-> weak_want && !weak_slot_valid);

  // S3 allocates only with an entry it holds: the claim of its op or the victim register.
  a_wt_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wt_alloc_valid |-> (s3_use_claim ? (s3_claim && wt_alloc_idx == s3_claim_idx) : victim_entry_valid));

  a_victim_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) victim_take |-> victim_entry_valid && !held_drop);

  a_return_claimed :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> s3_claim && !(wt_alloc_valid && s3_use_claim));

  // A write that needs its own tracker reaches S3 with its claim, unless it was issued while the link was down or
  // is an ownership write issued while allocation was still on.
  a_write_claimed :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim_missing |-> $past(!link_active, 3) || (s3_own_write && $past(alloc_enable, 3)));

  // SNOOP CLASSES
  // A new snoop goes ahead of a woken one until the woken snoops are due.
  a_new_snoop_first :
  assert property (@(posedge clk) disable iff (!rst_n) take_replay_snoop && snoop_ok |-> woken_due);

  a_woken_due_first :
  assert property (@(posedge clk) disable iff (!rst_n) woken_due |-> !take_snoop);

  a_clf_alloc_granted :
  assert property (@(posedge clk) disable iff (!rst_n) clf_alloc_valid |-> clf_gnt);

  // MATCHES OF RETIRED TRACKERS
  // Retire pulses seen since the op in S2 or S3 was in S1, kept apart from the bank's own copy.
  logic [ NumWrTrk-1:0] wt_retired_s2;
  logic [ NumWrTrk-1:0] wt_retired_s3;
  logic [NumClfTrk-1:0] clf_retired_s2;
  logic [NumClfTrk-1:0] clf_retired_s3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_retired_s2  <= '0;
      wt_retired_s3  <= '0;
      clf_retired_s2 <= '0;
      clf_retired_s3 <= '0;
    end else begin
      wt_retired_s2  <= wt_retiring;
      wt_retired_s3  <= wt_retired_s2 | wt_retiring;
      clf_retired_s2 <= clf_retiring;
      clf_retired_s3 <= clf_retired_s2 | clf_retiring;
    end
  end

  // A tracker allocated by S3 after it retired is a new match, forwarded to the op in S1 or S2.
  logic [NumWrTrk-1:0] wt_alloc_vec;
  logic [NumWrTrk-1:0] wt_alloc_s2;
  logic [NumWrTrk-1:0] wt_alloc_s3;

  always_comb begin
    wt_alloc_vec = '0;
    if (wt_alloc_valid) wt_alloc_vec[wt_alloc_idx] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_alloc_s2 <= '0;
      wt_alloc_s3 <= '0;
    end else begin
      wt_alloc_s2 <= wt_alloc_vec;
      wt_alloc_s3 <= wt_alloc_s2 | wt_alloc_vec;
    end
  end

  a_wt_match_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_valid && s3_wt_match && !wt_alloc_s3[s3_wt_idx]) |->
      !(wt_retired_s3[s3_wt_idx] || wt_retiring[s3_wt_idx]));

  a_clf_match_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_valid && s3_clf_match) |-> !(clf_retired_s3[s3_clf_idx] || clf_retiring[s3_clf_idx]));

  // WHOLE-CACHE FLUSH
  a_hold_no_port_op :
  assert property (@(posedge clk) disable iff (!rst_n) flush_hold |-> (port_ready == '0));

  // Only the sweep itself takes write trackers while the flush holds allocation.
  a_hold_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_hold |-> !rt_alloc_valid && !clf_alloc_valid && !(wt_alloc_valid && s3_port));

  // From CacheFlushed to its GO-I every tracker stays idle and nothing is installed.
  a_cache_flushed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_flushed_pending |-> (rt_busy == '0) && (wt_busy == '0) && !rt_install_ready && !rt_alloc_valid &&
      !wt_alloc_valid && !clf_alloc_valid);

  // REPLAY BUFFER
  // A new op that parks always finds a free entry
  a_replay_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) replay_alloc |-> (free_count != '0));

  // Only the youngest AXI op of a line is a CAM tail, so a newer op parks behind exactly one entry.
  a_replay_cam_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cam_match));

  // No op parks on a free tracker. The write tracker allocated in the same cycle counts as busy.
  a_park_rt_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_RT) |-> rt_busy[rd_trk_t'(leave_wait_idx)]);

  a_park_wt_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_WT && !(wt_alloc_valid && wr_trk_t'(leave_wait_idx) == wt_alloc_idx))
      |-> wt_busy[wr_trk_t'(leave_wait_idx)]);

  a_park_clf_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_CLF) |-> clf_busy[clf_trk_t'(leave_wait_idx)]);

  // No AXI op parks on an orphaned tracker. A snoop may wait on an orphaned read tracker whose GO is in.
  a_park_rt_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_RT && !s3_snoop) |-> !rt_orphaned[rd_trk_t'(leave_wait_idx)]);

  a_park_wt_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_WT) |-> !wt_orphaned[wr_trk_t'(leave_wait_idx)]);

  a_park_clf_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_CLF) |-> !clf_orphaned[clf_trk_t'(leave_wait_idx)]);

  // Read trackers retired by an install while the op was in S1 or S2, kept apart from the bank's own copy.
  logic [RdTrkPerBank-1:0] rt_retire_vec;
  logic [RdTrkPerBank-1:0] rt_retired_s2;
  logic [RdTrkPerBank-1:0] rt_retired_s3;

  always_comb begin
    rt_retire_vec = '0;
    if (rt_retire_valid) rt_retire_vec[rt_retire_idx] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_retired_s2 <= '0;
      rt_retired_s3 <= '0;
    end else begin
      rt_retired_s2 <= rt_retire_vec;
      rt_retired_s3 <= rt_retired_s2 | rt_retire_vec;
    end
  end

  // A tracker that retired in the window is free even while its busy flag waits for the fill read.
  a_park_rt_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_RT) |-> !rt_retired_s3[rd_trk_t'(leave_wait_idx)]);

  a_park_entry_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (leave == LEAVE_PARK && leave_wait == WAIT_ENTRY) |-> replay_valid[entry_t'(leave_wait_idx)] &&
      !(replay_free && replay_free_entry == entry_t'(leave_wait_idx)));

  // WAITS FOR A FREE TRACKER
  // Each of these waits must be able to end. An entry that found no read tracker free wakes at the next edge once
  // one is free and allocation is open. An install wait needs a busy read tracker of the bank, and a wait for a free
  // write or CLFlush tracker ends within a few cycles once no tracker of the kind is busy.
  for (genvar e = 0; e < ReplayDepth; e++) begin : g_free_wait
    a_rt_alloc_wakes :
    assert property (@(posedge clk) disable iff (!rst_n)
        (replay_valid[e] && replay_wait[e] == WAIT_RT_ALLOC && rt_free_valid) |=> (replay_wait[e] != WAIT_RT_ALLOC));

    a_install_wait_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        (replay_valid[e] && replay_wait[e] == WAIT_RT_FREE && link_active) |-> (rt_busy != '0));

    a_wt_free_wait_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        (replay_valid[e] && replay_wait[e] == WAIT_WT_FREE && victim_entry_valid && !held_drop) |=>
        (replay_wait[e] != WAIT_WT_FREE));

    a_clf_free_wait_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        not ((replay_valid[e] && replay_wait[e] == WAIT_CLF_FREE && clf_busy == '0) [* 3]));
  end

  // LINE ORDER
  // A new AXI op that finishes in S3 has no older AXI op of its line waiting in the replay buffer.
  logic [ReplayDepth-1:0] older_axi_parked;

  for (genvar e = 0; e < ReplayDepth; e++) begin : g_older
    assign older_axi_parked[e] = replay_valid[e] && !replay_parked[e].snoop && (replay_parked[e].line == s3_line);
  end

  a_line_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s3_new_port && link_active && !s3_inactive && leave == LEAVE_DONE) |-> (older_axi_parked == '0));

  // Woken snoops are picked ahead of woken AXI ops.
  a_snoop_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n) axi_replay_take |-> (snoop_eligible == '0));

  // RECOVERY SWEEP
  a_sweep_redo_room :
  assert property (@(posedge clk) disable iff (!rst_n) redo_push |-> !redo_full);

  a_sweep_lost_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_lost |-> !link_active);

endmodule

bind iny_tag_bank iny_tag_chk u_tag_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_valid(port_valid),
    .port_ready(port_ready),
    .rt_install_valid(rt_install_valid),
    .rt_install_ready(rt_install_ready),
    .snp_op_valid(snp_op_valid),
    .snp_op_ready(snp_op_ready),
    .snp_tag_wait(u_arb.tag_block && (snp_op.line[iny_pkg::BankW] == u_arb.tag_block_half)),
    .maint_op_valid(maint_op_valid),
    .maint_op_ready(maint_op_ready),
    .takes({
      u_arb.take_snoop,
      u_arb.take_replay_snoop,
      u_arb.take_install,
      u_arb.take_replay,
      u_arb.take_redo,
      u_arb.take_maint,
      u_arb.take_port
    }),
    .credits(u_arb.credits),
    .s1_valid(s1_valid),
    .s2_valid(s2_valid),
    .s3_valid(s3_valid),
    .s1_set(s1_op.set),
    .s2_set(s2_op.set),
    .s3_set(s3_op.set),
    .s1_maint(s1_op.src == iny_tag_pkg::SRC_MAINT),
    .s2_maint(s2_op.src == iny_tag_pkg::SRC_MAINT),
    .s3_takes_credit(u_arb.s3_takes_credit),
    .dop_valid(dop_valid),
    .tag_read_even(u_arrays.g_tag_half[0].read),
    .tag_write_even(u_arrays.g_tag_half[0].write),
    .tag_read_odd(u_arrays.g_tag_half[1].read),
    .tag_write_odd(u_arrays.g_tag_half[1].write),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_free_valid(rt_free_valid),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_alloc_idx(wt_alloc_idx),
    .write_entry_valid(write_entry_valid),
    .victim_entry_valid(victim_valid_q),
    .weak_slot_valid(wt_weak_slot_valid),
    .refill_write(wt_refill_write),
    .refill_victim(wt_refill_victim),
    .held_drop(wt_held_drop),
    .claim_write(claim_write),
    .claim_slot(claim_slot),
    .s3_claim(s3_valid && s3_claim),
    .s3_use_claim(u_decide.use_claim),
    .s3_claim_idx(s3_op.claim_idx),
    .victim_take(victim_take),
    .return_valid(s3_return),
    .claim_missing(claim_missing),
    .s3_own_write(s3_op.kind == iny_pkg::LOP_WR_OWN),
    .alloc_enable(ctrl.alloc_enable),
    .weak_want(wt_weak_want),
    .write_want(wt_write_want),
    .weak_grant(wt_weak_grant),
    .recall_seen(wt_weak_recall || u_held.recall_pending),
    .take_snoop(u_arb.take_snoop),
    .take_replay_snoop(u_arb.take_replay_snoop),
    .snoop_ok(u_arb.snoop_ok),
    .woken_due(u_arb.woken_due),
    .rt_busy(rt_busy),
    .rt_orphaned(rt_orphaned),
    .wt_busy(wt_busy),
    .wt_orphaned(wt_orphaned),
    .clf_busy(clf_busy),
    .clf_orphaned(clf_orphaned),
    .clf_alloc_valid(clf_alloc_valid),
    .clf_gnt(clf_gnt),
    .wt_retiring(wt_retiring),
    .clf_retiring(clf_retiring),
    .s3_wt_match(wt_match_s3),
    .s3_wt_idx(s3.wt_idx),
    .s3_clf_match(clf_match_s3),
    .s3_clf_idx(s3.clf_idx),
    .flush_hold(flush_hold),
    .cache_flushed_pending(cache_flushed_pending),
    .s3_port(s3_valid && s3_op.src == iny_tag_pkg::SRC_PORT),
    .s3_snoop(s3_op.src == iny_tag_pkg::SRC_SNOOP),
    .leave(s3_valid ? leave : iny_tag_pkg::LEAVE_NONE),
    .leave_wait(leave_wait),
    .leave_wait_idx(leave_wait_idx),
    .replay_alloc(u_replay.alloc),
    .free_count(free_count),
    .replay_valid(u_replay.valid),
    .replay_parked(u_replay.parked),
    .replay_wait(u_replay.wait_kind),
    .replay_free(replay_free),
    .replay_free_entry(s3_op.entry),
    .s3_new_port(s3_valid && s3_op.src == iny_tag_pkg::SRC_PORT && !s3_op.replay),
    .s3_inactive(s3_op.inactive),
    .s3_line(s3_op.line),
    .rt_retire_valid(rt_retire_valid),
    .rt_retire_idx(rt_retire_idx),
    .cam_match(u_replay.cam_match),
    .snoop_eligible(u_replay.snoop_eligible),
    .axi_replay_take(u_arb.take_replay),
    .redo_push(u_sweep.redo_push),
    .redo_full(u_sweep.redo_full),
    .sweep_lost(sweep_lost),
    .link_active(link_active)
);
