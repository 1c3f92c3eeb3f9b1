// Assertions for the write trackers.
module iny_wb_chk
  import iny_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     link_active,
    input logic      [NumBanks-1:0] alloc_valid,
    input wr_trk_t                  alloc_idx      [NumBanks],
    input logic      [NumBanks-1:0] alloc_weak,
    input logic      [NumWrTrk-1:0] alloc_hit,
    input bank_t                    owner          [NumWrTrk],
    input logic      [NumBanks-1:0] snoop_valid,
    input wr_trk_t                  snoop_idx      [NumBanks],
    input logic      [NumBanks-1:0] snoop_take_data,
    input logic      [NumWrTrk-1:0] busy,
    input logic      [NumWrTrk-1:0] retiring,
    input logic      [NumWrTrk-1:0] req_issued,
    input logic      [NumWrTrk-1:0] cancelled,
    input logic      [NumWrTrk-1:0] issue_take,
    input logic                     offer_valid,
    input wr_trk_t                  offer_idx,
    input logic      [NumWrTrk-1:0] pull_take,
    input logic                     rd_bogus_q,
    input logic      [         1:0] rsp_valid,
    input wr_trk_t                  rsp_idx        [       2],
    input logic                     buf_valid,
    input wr_trk_t                  buf_idx,
    input logic                     req_valid,
    input d2h_req_t                 req,
    input logic                     req_ready,
    input logic                     wr_data_valid,
    input d2h_data_t                wr_data,
    input logic                     wr_data_ready,
    input logic      [         1:0] cmpl_valid,
    input logic      [         1:0] cmpl_error,
    input logic      [         1:0] err_drop,

    // entries held by the banks and weak slots
    input logic                   abort,
    input logic    [NumWrTrk-1:0] held,
    input logic    [NumWrTrk-1:0] free,
    input logic    [NumBanks-1:0] held_write_valid,
    input logic    [NumBanks-1:0] held_victim_valid,
    input logic    [NumBanks-1:0] write_want,
    input logic    [NumBanks-1:0] refill_write,
    input logic    [NumBanks-1:0] refill_victim,
    input wr_trk_t                refill_idx       [NumBanks],
    input logic                   held_drop,
    input logic    [NumBanks-1:0] return_valid,
    input wr_trk_t                return_idx       [NumBanks],
    input logic    [NumBanks-1:0] weak_want,
    input logic    [NumBanks-1:0] weak_slot_valid,
    input logic    [NumBanks-1:0] weak_grant,
    input logic    [NumBanks-1:0] weak_return,
    input logic    [  WrTrkW+1:0] slots_out,
    input logic    [  WrTrkW+1:0] weak_busy,
    input logic    [    WrTrkW:0] weak_write_cap,
    input logic    [NumBanks-1:0] match_valid,
    input wr_trk_t                match_idx        [NumBanks],

    // timeouts and orphans
    input logic  [NumWrTrk-1:0] orphaned,
    input logic  [NumWrTrk-1:0] orphan_take,
    input logic  [NumWrTrk-1:0] done,
    input logic  [NumWrTrk-1:0] timeout_ready,
    input logic  [NumWrTrk-1:0] retire_pick,
    input logic  [NumWrTrk-1:0] timeout_pick,
    input logic  [NumWrTrk-1:0] complete,
    input logic  [NumWrTrk-1:0] weak_write,
    input port_t                cmpl_port    [NumWrTrk],
    input logic  [NumPorts-1:0] weak_orphaned,

    // write CQIDs
    input logic     [NumWrCqid-1:0] cqid_free,
    input logic                     bind_valid,
    input wr_cqid_t                 bind_cqid,
    input wr_trk_t                  bind_idx,
    input logic     [          1:0] release_valid,
    input wr_cqid_t                 release_cqid [2],

    // error queue of the retire stage
    input int unsigned err_depth,
    input int unsigned err_count,
    input int unsigned err_pushed,

    // messages until they transfer
    input logic        [NumWrTrk-1:0] is_evict,
    input logic        [NumWrTrk-1:0] pull_committed,
    input logic        [NumWrTrk-1:0] retire_okay,
    input int unsigned                out_count,
    input int unsigned                unsent_count,
    input logic                       unsent_stage_valid,
    input logic                       wr_data_sent,
    input int unsigned                lost_depth,
    input int unsigned                lost_count,
    input logic        [         1:0] lost_push
);

  // LANE PICKS
  // Lane l retires or answers the trackers whose index is l modulo two, at most one a cycle.
  logic    [NumWrTrk-1:0] lane_pick_vec;
  logic    [         1:0] lane_timeout;
  logic    [         1:0] retire_valid;
  wr_trk_t                retire_idx    [2];

  assign lane_pick_vec = retiring | orphan_take;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lane_timeout[lane] = 1'b0;
      retire_valid[lane] = 1'b0;
      retire_idx[lane]   = '0;
      for (int i = lane; i < NumWrTrk; i += 2) begin
        if (lane_pick_vec[i]) retire_idx[lane] = wr_trk_t'(i);
        if (orphan_take[i]) lane_timeout[lane] = 1'b1;
        if (retiring[i]) retire_valid[lane] = 1'b1;
      end
    end
  end

  // SHADOW STATE
  logic [NumWrTrk-1:0] named;
  logic [NumWrTrk-1:0] commit;
  logic [NumWrTrk-1:0] taken_shadow;
  logic [NumWrTrk-1:0] retired_shadow;
  logic                expect_bogus;

  always_comb begin
    named = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_valid[b]) named[snoop_idx[b]] = 1'b1;
    end
  end

  assign commit = pull_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_shadow   <= '0;
      retired_shadow <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (snoop_valid[b] && snoop_take_data[b]) taken_shadow[snoop_idx[b]] <= 1'b1;
      end
      retired_shadow <= retired_shadow | retiring;
      for (int i = 0; i < NumWrTrk; i++) begin
        if (alloc_hit[i]) begin
          taken_shadow[i]   <= 1'b0;
          retired_shadow[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_bogus <= (commit & taken_shadow) != '0;
  end

  // COMPLETION SHADOW
  // Records which trackers have answered their AXI write, from the completion lanes alone.
  logic    [NumWrTrk-1:0] answered;
  wr_trk_t                cmpl_idx          [2];
  logic    [         1:0] cmpl_was_complete;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answered <= '0;
    end else begin
      answered <= answered & ~alloc_hit;
      for (int lane = 0; lane < 2; lane++) begin
        if (cmpl_valid[lane]) answered[cmpl_idx[lane]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cmpl_idx <= retire_idx;
    for (int lane = 0; lane < 2; lane++) begin
      cmpl_was_complete[lane] <= complete[retire_idx[lane]];
    end
  end

  // ALLOCATION
  // Every array written at allocation has one write port per bank, selected for each entry by the
  // bank that holds it. No entry may be named by two banks in a cycle, and each allocation must
  // reach the entry through its owner's port.
  logic [NumWrTrk-1:0] alloc_named;
  logic [NumWrTrk-1:0] alloc_named_twice;

  always_comb begin
    alloc_named       = '0;
    alloc_named_twice = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (alloc_valid[b]) begin
        alloc_named_twice[alloc_idx[b]] = alloc_named[alloc_idx[b]];
        alloc_named[alloc_idx[b]] = 1'b1;
      end
    end
  end

  a_array_write_ports :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_named_twice == '0);

  for (genvar b = 0; b < NumBanks; b++) begin : g_alloc
    a_alloc_through_owner :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[b] |-> (owner[alloc_idx[b]] == bank_t'(b)));

    a_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[b] |-> !busy[alloc_idx[b]]);
  end

  a_alloc_written :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_hit
  ) == $countones(
      alloc_valid
  ));

  // HELD ENTRIES
  // Shadow of the entries each bank holds, from the refill, allocation, return and drop events.
  logic [NumWrTrk-1:0] held_by    [NumBanks];
  logic [NumWrTrk-1:0] held_any;
  logic [NumWrTrk-1:0] held_twice;

  always_ff @(posedge clk) begin
    if (!rst_n || held_drop) begin
      for (int b = 0; b < NumBanks; b++) held_by[b] <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        for (int i = 0; i < NumWrTrk; i++) begin
          if ((alloc_valid[b] && (alloc_idx[b] == wr_trk_t'(i))) ||
              (return_valid[b] && (return_idx[b] == wr_trk_t'(i)))) begin
            held_by[b][i] <= 1'b0;
          end
          if ((refill_write[b] || refill_victim[b]) && (refill_idx[b] == wr_trk_t'(i)))
            held_by[b][i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    held_any   = '0;
    held_twice = '0;
    for (int b = 0; b < NumBanks; b++) begin
      held_twice = held_twice | (held_any & held_by[b]);
      held_any   = held_any | held_by[b];
    end
  end

  a_held_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) held_twice == '0);

  a_held_is_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) held == held_any);

  a_held_no_line :
  assert property (@(posedge clk) disable iff (!rst_n) (held & busy) == '0);

  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) free == ~(busy | held));

  a_no_alloc_on_drop :
  assert property (@(posedge clk) disable iff (!rst_n) held_drop |-> (alloc_valid == '0));

  a_no_refill_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> ((refill_write | refill_victim) == '0));

  for (genvar b = 0; b < NumBanks; b++) begin : g_held
    a_taken_was_held :
    assert property (@(posedge clk) disable iff (!rst_n || held_drop) alloc_valid[b] |-> held_by[b][alloc_idx[b]]);

    a_returned_was_held :
    assert property (@(posedge clk) disable iff (!rst_n || held_drop) return_valid[b] |->
                     held_by[b][return_idx[b]] && !(alloc_valid[b] && (alloc_idx[b] == return_idx[b])));

    a_refill_free :
    assert property (@(posedge clk) disable iff (!rst_n) (refill_write[b] || refill_victim[b]) |->
                     free[refill_idx[b]]);

    a_refill_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(refill_write[b] && refill_victim[b]) && !(refill_write[b] && held_write_valid[b]) &&
        !(refill_victim[b] && held_victim_valid[b]));

    a_refill_write_wanted :
    assert property (@(posedge clk) disable iff (!rst_n) refill_write[b] |-> write_want[b]);

    a_match_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) match_valid[b] |-> !held[match_idx[b]]);
  end

  // BANK REGISTERS AND CLAIMS
  // Shadow of the index in each bank register. An entry held outside both registers has been
  // claimed by an op between S0 and S3, which uses it or gives it back when it leaves S3.
  localparam int unsigned ClaimLimit = 32;

  wr_trk_t                write_reg   [NumBanks];
  wr_trk_t                victim_reg  [NumBanks];
  logic    [NumWrTrk-1:0] in_reg;
  logic    [NumWrTrk-1:0] in_two_regs;
  logic    [         5:0] claim_age   [NumWrTrk];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (refill_write[b]) write_reg[b] <= refill_idx[b];
      if (refill_victim[b]) victim_reg[b] <= refill_idx[b];
    end
  end

  always_comb begin
    in_reg      = '0;
    in_two_regs = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (held_write_valid[b]) begin
        in_two_regs[write_reg[b]] = in_reg[write_reg[b]];
        in_reg[write_reg[b]] = 1'b1;
      end
      if (held_victim_valid[b]) begin
        in_two_regs[victim_reg[b]] = in_two_regs[victim_reg[b]] | in_reg[victim_reg[b]];
        in_reg[victim_reg[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (!rst_n || !held[i] || in_reg[i]) begin
        claim_age[i] <= '0;
      end else if (claim_age[i] != 6'(ClaimLimit)) begin
        claim_age[i] <= claim_age[i] + 1'b1;
      end
    end
  end

  a_register_held :
  assert property (@(posedge clk) disable iff (!rst_n) (in_reg & ~held) == '0);

  a_register_apart :
  assert property (@(posedge clk) disable iff (!rst_n) in_two_regs == '0);

  for (genvar i = 0; i < NumWrTrk; i++) begin : g_claim
    a_claim_resolved :
    assert property (@(posedge clk) disable iff (!rst_n) claim_age[i] != 6'(ClaimLimit));
  end

  // Slots each bank holds, in its register or claimed by a weak write between S0 and S3.
  localparam int MaxSlotClaims = 4;

  int bank_slots[NumBanks];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (!rst_n || held_drop) begin
        bank_slots[b] <= 0;
      end else begin
        bank_slots[b] <= bank_slots[b] + int'(weak_grant[b]) - int'(weak_return[b]) -
            int'(alloc_valid[b] && alloc_weak[b]);
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_slots
    a_slot_register_counted :
    assert property (@(posedge clk) disable iff (!rst_n) bank_slots[b] >= int'(weak_slot_valid[b]));

    a_slot_claims_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) bank_slots[b] - int'(weak_slot_valid[b]) <= MaxSlotClaims);
  end

  // WEAK SLOTS
  // Slots out may stay above a lowered cap until the recall has come back, and the claimed slots
  // have reached S3. Eight cycles is the settle time allowed.
  localparam int unsigned SettleCycles = 8;

  logic [WrTrkW:0] cap_q;
  logic [     3:0] settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q  <= '0;
      settle <= '0;
    end else begin
      cap_q <= weak_write_cap;
      if (weak_write_cap != cap_q) begin
        settle <= '0;
      end else if (settle != 4'(SettleCycles)) begin
        settle <= settle + 1'b1;
      end
    end
  end

  a_weak_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(weak_grant));

  a_weak_grant_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_grant & ~(weak_want & ~weak_slot_valid)) == '0);

  a_weak_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) (weak_grant != '0) |->
                   (32'(slots_out) + 32'(weak_busy) < 32'(weak_write_cap)) && !abort);

  // The settle count is registered, so the cycle that changes the cap is left out here.
  a_weak_slots_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (settle == 4'(SettleCycles)) && (weak_write_cap == cap_q) |->
                   (32'(slots_out) <= 32'(weak_write_cap)));

  a_weak_slots_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || held_drop) ($countones(
      weak_return
  ) + $countones(
      alloc_valid & alloc_weak
  )) <= 32'(slots_out));

  a_weak_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(weak_busy) == $countones(
      busy & weak_write
  ));

  // SNOOP INTERPLAY
  a_no_issue_under_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_take & named) == '0);

  a_no_offer_under_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !named[offer_idx]);

  a_no_commit_under_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (commit & named) == '0);

  a_snoop_names_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (named & ~busy) == '0);

  a_bogus_is_data_left :
  assert property (@(posedge clk) disable iff (!rst_n) (commit != '0) |=> (rd_bogus_q == expect_bogus));

  // TRACKER LIFE
  a_complete_once :
  assert property (@(posedge clk) disable iff (!rst_n) (retiring & retired_shadow) == '0);

  a_offer_unissued :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) offer_valid |->
                   busy[offer_idx] && !req_issued[offer_idx]);

  a_issue_once :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_take & (~busy | req_issued | cancelled)) == '0);

  a_retire_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (retiring & ~busy) == '0);

  a_buffer_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) buf_valid |-> busy[buf_idx]);

  a_rsp_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[0] |-> busy[rsp_idx[0]]);

  // The H2D input routes each lane by CQID, so lane 1 can reach the write trackers without lane 0.
  a_rsp_lane1_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[1] |-> busy[rsp_idx[1]]);

  logic [NumWrTrk/2-1:0] even_picks;
  logic [NumWrTrk/2-1:0] odd_picks;

  always_comb begin
    for (int i = 0; i < NumWrTrk / 2; i++) begin
      even_picks[i] = lane_pick_vec[2*i];
      odd_picks[i]  = lane_pick_vec[2*i+1];
    end
  end

  a_retire_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(even_picks) && $onehot0(odd_picks));

  a_timeout_or_retire :
  assert property (@(posedge clk) disable iff (!rst_n) (retiring & orphan_take) == '0);

  a_cmpl_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) (cmpl_valid != '0) |-> (($past(
      retiring
  ) != '0) || ($past(
      lane_timeout
  ) != '0)));

  // TIMEOUTS AND ORPHANS
  a_orphan_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~busy) == '0);

  a_orphan_once :
  assert property (@(posedge clk) disable iff (!rst_n) (orphan_take & orphaned) == '0);

  // Orphaned flags rise only in the cycle after a timeout takes a lane.
  logic [NumWrTrk-1:0] orphaned_q;
  logic [NumWrTrk-1:0] orphan_take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphaned_q    <= '0;
      orphan_take_q <= '0;
    end else begin
      orphaned_q    <= orphaned;
      orphan_take_q <= orphan_take;
    end
  end

  a_orphan_on_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~orphaned_q & ~orphan_take_q) == '0);

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_timeout_answers_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        (lane_timeout[lane] && complete[retire_idx[lane]]) |=> cmpl_valid[lane] && cmpl_error[lane]);

    // Each write tracker that carries an AXI write answers it exactly once, by timeout or retirement.
    a_cmpl_once :
    assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid[lane] |-> !answered[cmpl_idx[lane]]);

    a_cmpl_by_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        (retire_valid[lane] && complete[retire_idx[lane]]) |=> answered[cmpl_idx[lane]] || cmpl_valid[lane]);

    a_cmpl_only_complete :
    assert property (@(posedge clk) disable iff (!rst_n) cmpl_valid[lane] |-> cmpl_was_complete[lane]);
  end

  // The flag of each port is registered once from the orphaned weak writes of that port.
  logic [NumPorts-1:0] weak_orphaned_expect;
  logic                weak_orphaned_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_orphaned_expect <= '0;
      weak_orphaned_known  <= 1'b0;
    end else begin
      weak_orphaned_known <= 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        weak_orphaned_expect[p] <= 1'b0;
        for (int i = 0; i < NumWrTrk; i++) begin
          if (orphaned[i] && weak_write[i] && (cmpl_port[i] == port_t'(p)))
            weak_orphaned_expect[p] <= 1'b1;
        end
      end
    end
  end

  a_weak_orphaned :
  assert property (@(posedge clk) disable iff (!rst_n || !weak_orphaned_known) weak_orphaned == weak_orphaned_expect);

  a_err_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) err_drop == '0);

  // REGISTERED PICK
  // A lane picks from the ready flags, and the tracker retires or is orphaned in the next cycle.
  logic [NumWrTrk-1:0] retire_pick_q;
  logic [NumWrTrk-1:0] timeout_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_pick_q  <= '0;
      timeout_pick_q <= '0;
    end else begin
      retire_pick_q  <= retire_pick;
      timeout_pick_q <= timeout_pick;
    end
  end

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((retire_pick & ~done) == '0) && ((timeout_pick & ~timeout_ready) == '0));

  a_pick_retires_it :
  assert property (@(posedge clk) disable iff (!rst_n)
      (retiring == retire_pick_q) && (orphan_take == timeout_pick_q));

  a_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((retire_pick | timeout_pick) & (retiring | orphan_take)) == '0);

  a_retire_frees :
  assert property (@(posedge clk) disable iff (!rst_n) (retiring != '0) |=> (busy & $past(retiring)) == '0);

  a_err_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) err_count + err_pushed <= err_depth);

  // WRITE CQIDS
  // Shadow of the CQID each tracker holds, built from the bind events alone.
  wr_cqid_t                 shadow_cqid     [NumWrTrk];
  logic     [ NumWrTrk-1:0] shadow_bound;
  logic     [ NumWrTrk-1:0] retired_bound_q;
  logic     [NumWrCqid-1:0] cqid_held;
  logic                     cqid_held_twice;
  logic     [NumWrCqid-1:0] release_expect;
  logic     [NumWrCqid-1:0] release_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      shadow_bound    <= '0;
      retired_bound_q <= '0;
    end else begin
      retired_bound_q <= retiring & shadow_bound;
      shadow_bound    <= shadow_bound & ~retiring;
      if (bind_valid) shadow_bound[bind_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_valid) shadow_cqid[bind_idx] <= bind_cqid;
  end

  always_comb begin
    cqid_held       = '0;
    cqid_held_twice = 1'b0;
    release_expect  = '0;
    release_seen    = '0;
    for (int i = 0; i < NumWrTrk; i++) begin
      if (shadow_bound[i]) begin
        if (cqid_held[shadow_cqid[i]]) cqid_held_twice = 1'b1;
        cqid_held[shadow_cqid[i]] = 1'b1;
      end
      if (retired_bound_q[i]) release_expect[shadow_cqid[i]] = 1'b1;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (release_valid[lane]) release_seen[release_cqid[lane]] = 1'b1;
    end
  end

  a_cqid_bound_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid == (issue_take != '0));

  a_cqid_bound_to_issued :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> issue_take[bind_idx]);

  a_cqid_req_carries_bind :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> req_valid && (req.cqid == wr_cqid(
      bind_cqid
  )));

  a_cqid_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) bind_valid |-> cqid_free[bind_cqid] && !cqid_held[
      bind_cqid]);

  a_cqid_one_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) !cqid_held_twice);

  a_cqid_at_most_all :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(shadow_bound) <= NumWrCqid);

  a_cqid_bound_is_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) shadow_bound == (busy & req_issued));

  // Every CQID cqid_held at retirement comes back exactly once, in the next cycle.
  a_cqid_released_once :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) release_seen == release_expect);

  a_cqid_released_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (release_valid == 2'b11) |-> release_cqid[0] != release_cqid[1]);

  a_cqid_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (cqid_free & cqid_held) == '0);

  a_cqid_none_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (cqid_free | cqid_held | release_expect) == '1);

  // An unbound tracker leaves only through a snoop cancel or an abort, timed out or not, so a dirty
  // victim is sent exactly once.
  a_unbound_retires_cancelled :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) (retiring & ~req_issued & ~cancelled) == '0);

  // TIMEOUT ORDER
  // Shadow of the tick each timeout belongs to and of whether its tracker was bound at that tick. A
  // timeout taken while a timeout of the same tick that belongs ahead of it still waits breaks the
  // order of the TIMEOUT events, which enter the error queue one a cycle in the order taken.
  int unsigned                ready_count;
  int unsigned                ready_tick       [NumWrTrk];
  logic        [NumWrTrk-1:0] ready_q;
  logic        [NumWrTrk-1:0] ready_was_bound;
  logic        [NumWrTrk-1:0] ready_rise;
  int unsigned                tick_of          [NumWrTrk];
  logic        [NumWrTrk-1:0] class_bound;
  logic        [NumWrTrk-1:0] jumped;

  assign ready_rise = timeout_ready & ~ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q     <= '0;
      ready_count <= 0;
    end else begin
      ready_q <= timeout_ready;
      if (ready_rise != '0) ready_count <= ready_count + 1;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (ready_rise[i]) begin
        ready_tick[i]      <= ready_count;
        ready_was_bound[i] <= shadow_bound[i];
      end
    end
  end

  always_comb begin
    jumped = '0;
    for (int i = 0; i < NumWrTrk; i++) begin
      tick_of[i]     = ready_rise[i] ? ready_count : ready_tick[i];
      class_bound[i] = ready_rise[i] ? shadow_bound[i] : ready_was_bound[i];
    end
    for (int t = 0; t < NumWrTrk; t++) begin
      if (timeout_pick[t]) begin
        for (int u = 0; u < NumWrTrk; u++) begin
          if ((u != t) && timeout_ready[u] && !orphan_take[u] && !timeout_pick[u] && (tick_of[u] == tick_of[t]) &&
              class_bound[u] && (!class_bound[t] || (shadow_cqid[u] < shadow_cqid[t])))
            jumped[t] = 1'b1;
        end
      end
    end
  end

  a_timeout_one_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(timeout_pick));

  a_timeout_order :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) jumped == '0);

  // HANDSHAKES
  // An offered request may drop its valid only in a cycle a snoop names its tracker.
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && !req_ready && link_active) |=>
                   (!link_active || !req_valid || $stable(
      req
  )));

  a_req_withdrawn_by_snoop :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid && !req_ready && link_active) ##1
                   (link_active && !req_valid) |-> named[offer_idx]);

  a_wr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_data_valid && !wr_data_ready && link_active) |=>
                   (!link_active || (wr_data_valid && $stable(
      wr_data
  ))));

  // MESSAGES UNTIL THEY TRANSFER
  // A write returns OKAY only after its pull has been committed, so no busy tracker holds data of a
  // write that has already returned OKAY.
  a_okay_write_pulled :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_okay & ~is_evict & ~pull_committed) == '0);

  a_unsent_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) unsent_count == out_count);

  a_sent_was_staged :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_sent |-> unsent_stage_valid);

  a_staged_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (wr_data_valid && wr_data_ready) |=> !link_active || unsent_stage_valid);

  a_lost_fits :
  assert property (@(posedge clk) disable iff (!rst_n) lost_count + $countones(lost_push) <= lost_depth);

  a_lost_only_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) (lost_push != '0) |-> !link_active);

endmodule

bind iny_wb iny_wb_chk u_wb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_active      (csr.link_active),
    .alloc_valid      (wt.alloc_valid),
    .alloc_idx        (alloc_idx),
    .alloc_weak       (alloc_weak),
    .alloc_hit        (alloc_hit),
    .owner            (owner),
    .snoop_valid      (wt.snoop_valid),
    .snoop_idx        (wt.snoop_idx),
    .snoop_take_data  (wt.snoop_take_data),
    .busy             (busy),
    .retiring         (retire),
    .req_issued       (req_issued),
    .cancelled        (cancelled),
    .issue_take       (issue_take),
    .offer_valid      (u_issue.offer_valid),
    .offer_idx        (u_issue.offer_idx),
    .pull_take        (pull_take),
    .rd_bogus_q       (u_issue.rd_bogus_q),
    .rsp_valid        (h2d_wt.rsp_valid),
    .rsp_idx          (h2d_wt.rsp_idx),
    .buf_valid        (wtbuf.valid),
    .buf_idx          (wtbuf.idx),
    .req_valid        (d2h.req_valid[ReqSrcWb]),
    .req              (d2h.req[ReqSrcWb]),
    .req_ready        (d2h.req_ready[ReqSrcWb]),
    .wr_data_valid    (d2h.wr_data_valid),
    .wr_data          (d2h.wr_data),
    .wr_data_ready    (d2h.wr_data_ready),
    .cmpl_valid       (cmpl_valid),
    .cmpl_error       ({cmpl_out[1].error, cmpl_out[0].error}),
    .err_drop         (answer_log_drop),
    .abort            (abort),
    .held             (held),
    .free             (free),
    .held_write_valid (wt.held_write_valid),
    .held_victim_valid(wt.held_victim_valid),
    .write_want       (wt.write_want),
    .refill_write     (wt.refill_write),
    .refill_victim    (wt.refill_victim),
    .refill_idx       (wt.refill_idx),
    .held_drop        (wt.held_drop),
    .return_valid     (wt.return_valid),
    .return_idx       (wt.return_idx),
    .weak_want        (wt.weak_want),
    .weak_slot_valid  (wt.weak_slot_valid),
    .weak_grant       (wt.weak_grant),
    .weak_return      (wt.weak_return),
    .slots_out        (slots_out),
    .weak_busy        (weak_busy),
    .weak_write_cap   (csr.ctrl.weak_write_cap),
    .match_valid      (wt.match_valid),
    .match_idx        (wt.match_idx),
    .orphaned         (orphaned),
    .orphan_take      (orphan_take),
    .done             (done),
    .timeout_ready    (timeout_ready),
    .retire_pick      (u_retire.retire_pick),
    .timeout_pick     (u_retire.timeout_pick),
    .complete         (complete),
    .weak_write       (weak_write),
    .cmpl_port        (u_entry.cmpl_port),
    .weak_orphaned    (weak_orphaned),
    .cqid_free        (cqid_free),
    .bind_valid       (h2d_wt.bind_valid),
    .bind_cqid        (h2d_wt.bind_cqid),
    .bind_idx         (h2d_wt.bind_idx),
    .release_valid    (release_valid),
    .release_cqid     (release_cqid),
    .err_depth        (u_retire.ErrDepth),
    .err_count        (32'(u_retire.err_count)),
    .err_pushed       (32'(u_retire.stage_count)),
    .is_evict         (is_evict),
    .pull_committed   (pull_committed),
    .retire_okay      (retire_okay),
    .out_count        (32'(u_issue.out_count)),
    .unsent_count     (32'(u_issue.u_unsent.count)),
    .unsent_stage_valid(u_issue.u_unsent.stage_valid),
    .wr_data_sent     (d2h.wr_data_sent),
    .lost_depth       (u_issue.u_unsent.LostDepth),
    .lost_count       (32'(u_issue.u_unsent.lost_count)),
    .lost_push        (u_issue.u_unsent.lost_push)
);
