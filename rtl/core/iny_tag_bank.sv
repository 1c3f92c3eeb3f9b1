// One tag bank: S0 arbitration, tag and state arrays, S2 compare, S3 decision and the replay buffer.
module iny_tag_bank
  import iny_pkg::*;
  import iny_tag_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk,
    input logic rst_n,

    // line operations, lanes already steered to this bank
    input  logic     [NumOpLanes-1:0] port_valid,
    input  line_op_t                  port_op   [NumOpLanes],
    output logic     [NumOpLanes-1:0] port_ready,

    // data bank queue
    output logic     dop_valid,
    output data_op_t dop,
    input  logic     dop_credit,

    // read trackers of this bank
    output logic                          rt_lookup_valid,
    output line_addr_t                    rt_lookup_line,
    input  logic                          rt_match_valid,
    input  rd_trk_t                       rt_match_idx,
    input  logic       [RdTrkPerBank-1:0] rt_busy,
    input  logic       [RdTrkPerBank-1:0] rt_go_received,
    input  logic                          rt_free_valid,
    output logic                          rt_alloc_valid,
    output rd_alloc_t                     rt_alloc,
    input  logic                          rt_install_valid,
    output logic                          rt_install_ready,
    input  install_t                      rt_install,
    output logic                          rt_retire_valid,
    output rd_trk_t                       rt_retire_idx,

    // write trackers
    output logic                      wt_lookup_valid,
    output line_addr_t                wt_lookup_line,
    input  logic                      wt_match_valid,
    input  wr_trk_t                   wt_match_idx,
    input  logic       [NumWrTrk-1:0] wt_busy,
    input  logic       [NumWrTrk-1:0] wt_retiring,
    input  logic       [NumWrTrk-1:0] wt_is_evict,
    input  logic       [NumWrTrk-1:0] wt_is_dirty,
    input  logic       [NumWrTrk-1:0] wt_req_issued,
    input  logic       [NumWrTrk-1:0] wt_pull_committed,
    input  logic       [NumWrTrk-1:0] wt_data_left,
    output logic                      wt_alloc_req,
    output logic                      wt_alloc_req_weak,
    input  logic                      wt_alloc_gnt,
    input  wr_trk_t                   wt_alloc_idx,
    output logic                      wt_alloc_valid,
    output wr_alloc_t                 wt_alloc,
    output logic                      wt_snoop_valid,
    output wr_trk_t                   wt_snoop_idx,
    output logic                      wt_snoop_cancel,
    output logic                      wt_snoop_take_data,
    output uqid_t                     wt_snoop_uqid,

    // snoops
    input  logic          snp_op_valid,
    input  snoop_op_t     snp_op,
    output logic          snp_op_ready,
    output logic          snp_result_valid,
    output snoop_result_t snp_result,

    // maintenance and CLFlush trackers
    input  logic                       maint_op_valid,
    input  maint_op_t                  maint_op,
    output logic                       maint_op_ready,
    output logic                       flush_result,
    output logic                       flush_again,
    output logic                       clf_lookup_valid,
    output line_addr_t                 clf_lookup_line,
    input  logic                       clf_match_valid,
    input  clf_trk_t                   clf_match_idx,
    input  logic       [NumClfTrk-1:0] clf_busy,
    input  logic       [NumClfTrk-1:0] clf_retiring,
    output logic                       clf_req,
    input  logic                       clf_gnt,
    output logic                       clf_alloc_valid,
    output line_addr_t                 clf_alloc_line,
    output port_t                      clf_alloc_port,
    output burst_t                     clf_alloc_burst,
    output logic                       trackers_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       cache_flushed_pending, // read by the bound checker only
    /* verilator lint_on UNUSEDSIGNAL */

    // completions, control, events
    output logic        cmpl_valid,
    output completion_t cmpl,
    input  csr_ctrl_t   ctrl,
    input  logic        link_active,
    input  logic        flush_hold,
    output logic        ev_lookup,
    output logic        ev_hit,
    output logic        ev_miss,
    output logic        ev_eviction
);

  // PIPELINE REGISTERS
  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  bank_op_t s1_op;
  bank_op_t s2_op;
  bank_op_t s3_op;

  // S2 lookup state
  tag_row_t s2_tag_row;
  state_word_t s2_state_word;
  logic s2_tail_valid;
  entry_t s2_tail_entry;

  // S3 lookup results
  tag_row_t s3_tag_row;
  logic s3_hit;
  way_t s3_hit_way;
  line_state_e s3_hit_state;
  logic s3_pending;
  logic s3_victim_valid;
  way_t s3_victim_way;
  line_state_e s3_victim_state;
  tag_t s3_victim_tag;
  logic s3_rt_match;
  rd_trk_t s3_rt_idx;
  logic s3_wt_match;
  wr_trk_t s3_wt_idx;
  logic s3_wt_dropped;
  logic s3_clf_match;
  clf_trk_t s3_clf_idx;
  logic s3_clf_dropped;
  logic s3_tail_valid;
  entry_t s3_tail_entry;
  logic s3_tag_may_write;
  logic s3_alloc_enable;
  logic s3_flush_valid;
  way_t s3_flush_way;
  line_state_e s3_flush_state;
  tag_t s3_flush_tag;
  logic s3_flush_more;

  // S0 ARBITRATION

  credit_t credits;
  logic credit_main;
  logic credit_snoop;
  logic [1:0] new_axi_inflight;
  logic [1:0] new_snoop_inflight;
  logic [1:0] new_write_inflight;
  entry_count_t free_count;
  entry_count_t wt_wait_count;
  logic axi_room;
  logic snoop_room;
  logic write_room;
  logic tag_block;
  logic tag_block_half;

  logic prefer_snoop;
  logic install_ok;
  logic snoop_ok;
  logic maint_ok;
  logic [NumOpLanes-1:0] port_ok;
  logic [NumOpLanes-1:0] port_grant;
  logic pick_valid;
  bank_op_t pick_op;

  logic take_install;
  logic take_snoop;
  logic take_replay;
  logic take_maint;
  logic take_port;
  logic s0_valid;
  logic s0_reads_tags;
  logic s0_takes_credit;
  bank_op_t s0_op;
  bank_op_t port_pick_op;
  bank_op_t install_op;
  bank_op_t snoop_op;
  bank_op_t maint_bank_op;

  function automatic logic set_busy(set_t set);
    return (s1_valid && s1_op.set == set) || (s2_valid && s2_op.set == set) || (s3_valid && s3_op.set == set);
  endfunction

  function automatic logic new_op(logic stage_valid, logic replay, op_src_e op_src, op_src_e src);
    return stage_valid && !replay && (op_src == src);
  endfunction

  // Ops that always wait for a write tracker, ownership writes included while allocation is off.
  function automatic logic uncached_write(lop_kind_e kind);
    return (kind == LOP_WR_WEAK) || (kind == LOP_WR_STRONG) || (kind == LOP_WR_OWN && !ctrl.alloc_enable);
  endfunction

  // The allocation write in S3 blocks only S0 reads of its own tag half.
  assign tag_block = s3_tag_may_write;
  assign tag_block_half = s3_op.set[0];

  function automatic logic tag_half_busy(logic parity);
    return tag_block && (parity == tag_block_half);
  endfunction

  // Admission
  always_comb begin
    new_axi_inflight = 2'(new_op(s1_valid, s1_op.replay, s1_op.src, SRC_PORT)) + 2'(
        new_op(s2_valid, s2_op.replay, s2_op.src, SRC_PORT)) + 2'(new_op(s3_valid, s3_op.replay, s3_op.src, SRC_PORT));
    new_snoop_inflight = 2'(new_op(s1_valid, s1_op.replay, s1_op.src, SRC_SNOOP)) +
        2'(new_op(s2_valid, s2_op.replay, s2_op.src, SRC_SNOOP)) +
        2'(new_op(s3_valid, s3_op.replay, s3_op.src, SRC_SNOOP));
    new_write_inflight = 2'(new_op(s1_valid, s1_op.replay, s1_op.src, SRC_PORT) && uncached_write(s1_op.kind)) +
        2'(new_op(s2_valid, s2_op.replay, s2_op.src, SRC_PORT) && uncached_write(s2_op.kind)) +
        2'(new_op(s3_valid, s3_op.replay, s3_op.src, SRC_PORT) && uncached_write(s3_op.kind));
  end

  // Every new op in S1..S3 may need a replay entry, and snoops keep a reserve of their own.
  assign snoop_room = free_count > entry_count_t'(new_axi_inflight) + entry_count_t'(new_snoop_inflight);
  assign axi_room = free_count > entry_count_t'(new_axi_inflight) + entry_count_t'(new_snoop_inflight) +
      entry_count_t'(SnoopParkReserve);
  assign write_room = (wt_wait_count + entry_count_t'(new_write_inflight)) < entry_count_t'(ReplayWriteWaitMax);

  assign credit_main = credits > credit_t'(DataQueueSnoopReserve);
  assign credit_snoop = credits != '0;

  // Candidates
  assign install_ok = rt_install_valid && !set_busy(set_of(rt_install.line)) && credit_main;
  assign snoop_ok = snp_op_valid && !set_busy(
      set_of(snp_op.line)
  ) && !tag_half_busy(
      snp_op.line[BankW]
  ) && credit_snoop && snoop_room;
  // Flush ops read the tags and may push a victim, so they need what a port op needs.
  assign maint_ok = maint_op_valid && !set_busy(
      maint_op.set
  ) && (maint_op.kind == MOP_INVALIDATE || (credit_main && !tag_half_busy(
      maint_op.set[0]
  )));

  for (genvar p = 0; p < NumOpLanes; p++) begin : g_port_ok
    set_t port_set;
    assign port_set = set_of(port_op[p].line);
    assign port_ok[p] = port_valid[p] && !set_busy(
        port_set
    ) && !tag_half_busy(
        port_set[0]
    ) && credit_main && axi_room && !flush_hold && (write_room || !uncached_write(
        port_op[p].kind
    ));
  end

  // Snoops and installs alternate ahead of everything else.
  assign take_snoop = snoop_ok && (prefer_snoop || !install_ok);
  assign take_install = install_ok && !take_snoop;
  assign take_replay = !take_snoop && !take_install && pick_valid;
  assign take_maint = !take_snoop && !take_install && !take_replay && maint_ok;
  assign take_port = !take_snoop && !take_install && !take_replay && !take_maint && (port_ok != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_snoop <= 1'b1;
    end else if (take_snoop || take_install) begin
      prefer_snoop <= take_install;
    end
  end

  iny_rr_arb #(
      .Width(NumOpLanes)
  ) u_port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(port_ok),
      .advance(take_port),
      .grant  (port_grant)
  );

  assign port_ready = take_port ? port_grant : '0;
  assign rt_install_ready = take_install;
  assign snp_op_ready = take_snoop;
  assign maint_op_ready = take_maint;

  // Op construction
  always_comb begin
    port_pick_op = '0;
    port_pick_op.src = SRC_PORT;
    for (int p = 0; p < NumOpLanes; p++) begin
      if (port_grant[p]) begin
        port_pick_op.kind = port_op[p].kind;
        port_pick_op.line = port_op[p].line;
        port_pick_op.full = port_op[p].full;
        port_pick_op.port = port_op[p].port;
        port_pick_op.rob_slot = port_op[p].rob_slot;
        port_pick_op.wbuf_idx = port_op[p].wbuf_idx;
        port_pick_op.burst = port_op[p].burst;
      end
    end
    port_pick_op.set = set_of(port_pick_op.line);
  end

  always_comb begin
    install_op = '0;
    install_op.src = SRC_INSTALL;
    install_op.kind = rt_install.kind;
    install_op.line = rt_install.line;
    install_op.set = set_of(rt_install.line);
    install_op.full = rt_install.full;
    install_op.port = rt_install.port;
    install_op.rob_slot = rt_install.rob_slot;
    install_op.wbuf_idx = rt_install.wbuf_idx;
    install_op.burst = rt_install.burst;
    install_op.rd_trk = rt_install.rd_trk;
    install_op.way = rt_install.way;
    install_op.go_state = rt_install.go_state;
    install_op.poison = rt_install.poison;
    install_op.orphan = rt_install.orphan;
    install_op.aborted = rt_install.aborted;
    install_op.no_allocate = rt_install.no_allocate;

    snoop_op = '0;
    snoop_op.src = SRC_SNOOP;
    snoop_op.line = snp_op.line;
    snoop_op.set = set_of(snp_op.line);
    snoop_op.snp_trk = snp_op.snp_trk;
    snoop_op.snp_opcode = snp_op.opcode;
    snoop_op.snp_uqid = snp_op.uqid;

    maint_bank_op = '0;
    maint_bank_op.src = SRC_MAINT;
    maint_bank_op.set = maint_op.set;
    maint_bank_op.mop = maint_op.kind;
  end

  always_comb begin
    s0_op = port_pick_op;
    if (take_snoop) s0_op = snoop_op;
    else if (take_install) s0_op = install_op;
    else if (take_replay) s0_op = pick_op;
    else if (take_maint) s0_op = maint_bank_op;
  end

  assign s0_valid = take_snoop || take_install || take_replay || take_maint || take_port;
  assign s0_reads_tags = take_snoop || take_replay || take_port || (take_maint && maint_op.kind == MOP_FLUSH);
  assign s0_takes_credit = s0_valid && !(take_maint && maint_op.kind == MOP_INVALIDATE);

  // Data-queue credits
  logic s3_takes_credit;
  assign s3_takes_credit = s3_valid && !(s3_op.src == SRC_MAINT && s3_op.mop == MOP_INVALIDATE);

  // A credit taken in S0 and not used by S3 comes back the cycle the op leaves S3.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= credit_t'(DataQueueDepth);
    end else begin
      credits <= credits - credit_t'(s0_takes_credit) + credit_t'(dop_credit) +
          credit_t'(s3_takes_credit && !dop_valid);
    end
  end

  // ARRAYS

  state_word_t s1_state_word;
  tag_row_t tag_rdata[2];
  logic state_write;
  state_word_t state_mask;
  state_word_t state_data;
  logic tag_write;
  tag_row_t tag_wdata;

  iny_rf_1r1w #(
      .Depth(SetsPerBank),
      .Width(StateWordW)
  ) u_state (
      .clk    (clk),
      .rd_en  (s0_valid),
      .rd_addr(s0_op.set),
      .rd_data(s1_state_word),
      .wr_en  (state_write),
      .wr_addr(s3_op.set),
      .wr_data(state_data),
      .wr_mask(state_mask)
  );

  always_comb begin
    tag_wdata = s3_tag_row;
    tag_wdata[s3_victim_way*TagW+:TagW] = tag_of(s3_op.line);
  end

  for (genvar half = 0; half < 2; half++) begin : g_tag_half
    logic read;
    logic write;
    logic [HalfSetW-1:0] addr;
    assign read  = s0_reads_tags && (s0_op.set[0] == half[0]);
    assign write = tag_write && (s3_op.set[0] == half[0]);
    assign addr  = write ? HalfSetW'(s3_op.set >> 1) : HalfSetW'(s0_op.set >> 1);

    iny_sram_1p #(
        .Depth(HalfSets),
        .Width(TagRowW)
    ) u_tags (
        .clk  (clk),
        .ce   (read || write),
        .we   (write),
        .addr (addr),
        .wdata(tag_wdata),
        .rdata(tag_rdata[half])
    );
  end

  // S1 LOOKUPS

  logic s1_searches;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_op <= s0_op;
    s2_op <= s1_op;
    s3_op <= s2_op;
  end

  assign s1_searches = s1_valid && (s1_op.src == SRC_PORT || s1_op.src == SRC_SNOOP);
  assign rt_lookup_valid = s1_searches;
  assign rt_lookup_line = s1_op.line;
  assign wt_lookup_valid = s1_searches;
  assign wt_lookup_line = s1_op.line;
  assign clf_lookup_valid = s1_searches;
  assign clf_lookup_line = s1_op.line;

  always_ff @(posedge clk) begin
    s2_tag_row <= s1_op.set[0] ? tag_rdata[1] : tag_rdata[0];
    s2_state_word <= s1_state_word;
  end

  // S2 COMPARE AND VICTIM

  logic s2_hit;
  way_t s2_hit_way;
  line_state_e s2_hit_state;
  logic s2_pending;
  logic s2_victim_valid;
  way_t s2_victim_way;
  line_state_e s2_victim_state;
  tag_t s2_victim_tag;
  logic s2_wt_match;
  logic s2_wt_dropped;
  logic s2_clf_match;
  logic s2_clf_dropped;
  logic s2_flush_valid;
  way_t s2_flush_way;
  line_state_e s2_flush_state;
  tag_t s2_flush_tag;
  logic s2_flush_more;
  clean_policy_e policy;

  iny_tag_compare u_compare (
      .tag         (tag_of(s2_op.line)),
      .tag_row     (s2_tag_row),
      .state_word  (s2_state_word),
      .hit         (s2_hit),
      .hit_way     (s2_hit_way),
      .hit_state   (s2_hit_state),
      .pending     (s2_pending),
      .victim_valid(s2_victim_valid),
      .victim_way  (s2_victim_way),
      .victim_state(s2_victim_state),
      .victim_tag  (s2_victim_tag),
      .flush_valid (s2_flush_valid),
      .flush_way   (s2_flush_way),
      .flush_state (s2_flush_state),
      .flush_tag   (s2_flush_tag),
      .flush_more  (s2_flush_more)
  );

  // Trackers that retire while the op is in flight are dropped from the match. The S1 lookup still
  // names a tracker retiring in that cycle, so last cycle's retire pulses are kept for the S2 check.
  logic [ NumWrTrk-1:0] wt_retired_s1;
  logic [NumClfTrk-1:0] clf_retired_s1;
  logic [ NumWrTrk-1:0] wt_retired_since_s1;
  logic [NumClfTrk-1:0] clf_retired_since_s1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_retired_s1  <= '0;
      clf_retired_s1 <= '0;
    end else begin
      wt_retired_s1  <= wt_retiring;
      clf_retired_s1 <= clf_retiring;
    end
  end

  assign wt_retired_since_s1 = wt_retiring | wt_retired_s1;
  assign clf_retired_since_s1 = clf_retiring | clf_retired_s1;
  assign s2_wt_match = wt_match_valid && !wt_retired_since_s1[wt_match_idx];
  assign s2_wt_dropped = wt_match_valid && wt_retired_since_s1[wt_match_idx];
  assign s2_clf_match = clf_match_valid && !clf_retired_since_s1[clf_match_idx];
  assign s2_clf_dropped = clf_match_valid && clf_retired_since_s1[clf_match_idx];

  // Tracker requests for S3
  // A write tracker is asked for any uncached write, for a miss whose victim leaves with a message,
  // for a flush write that finds its line and for a flush sweep line that leaves. An op that then
  // parks lets the grant go unused. No port op asks while the whole-cache flush holds allocation.
  assign policy = (ctrl.clean_policy == CLEAN_EVICT_NO_DATA || ctrl.clean_policy == CLEAN_EVICT) ?
      ctrl.clean_policy : CLEAN_SILENT;

  always_comb begin
    logic victim_leaves;
    logic hit_clean;
    logic hit_leaves;
    logic hit_owned;
    victim_leaves = (s2_victim_state == LINE_M) ||
        ((s2_victim_state == LINE_S || s2_victim_state == LINE_E) && policy != CLEAN_SILENT);
    hit_clean = s2_hit && (s2_hit_state == LINE_S || s2_hit_state == LINE_E);
    hit_leaves = (s2_hit && s2_hit_state == LINE_M) || (hit_clean && policy != CLEAN_SILENT);
    hit_owned = s2_hit && (s2_hit_state == LINE_M || s2_hit_state == LINE_E);
    wt_alloc_req = 1'b0;
    wt_alloc_req_weak = 1'b0;
    clf_req = 1'b0;
    if (s2_valid && s2_op.src == SRC_PORT && link_active && !flush_hold) begin
      if (s2_op.kind == LOP_FLUSH) begin
        wt_alloc_req = hit_leaves;
        clf_req = !hit_leaves && !s2_pending;
      end else if (uncached_write(s2_op.kind) && !(s2_op.kind == LOP_WR_OWN && hit_owned)) begin
        wt_alloc_req = 1'b1;
        wt_alloc_req_weak = (s2_op.kind == LOP_WR_WEAK) && !hit_leaves;
      end else if (s2_op.kind == LOP_READ || s2_op.kind == LOP_WR_OWN) begin
        wt_alloc_req = ctrl.alloc_enable && !s2_hit && !s2_pending && victim_leaves;
      end
    end
    if (s2_valid && s2_op.src == SRC_MAINT && s2_op.mop == MOP_FLUSH && link_active) begin
      wt_alloc_req = s2_flush_valid && ((s2_flush_state == LINE_M) || policy != CLEAN_SILENT);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_tag_may_write <= 1'b0;
    end else begin
      s3_tag_may_write <= s2_valid && s2_op.src == SRC_PORT && (s2_op.kind == LOP_READ || s2_op.kind == LOP_WR_OWN) &&
          !s2_hit && ctrl.alloc_enable;
    end
  end

  always_ff @(posedge clk) begin
    s3_tag_row <= s2_tag_row;
    s3_hit <= s2_hit;
    s3_hit_way <= s2_hit_way;
    s3_hit_state <= s2_hit_state;
    s3_pending <= s2_pending;
    s3_victim_valid <= s2_victim_valid;
    s3_victim_way <= s2_victim_way;
    s3_victim_state <= s2_victim_state;
    s3_victim_tag <= s2_victim_tag;
    s3_rt_match <= rt_match_valid;
    s3_rt_idx <= rt_match_idx;
    s3_wt_match <= s2_wt_match;
    s3_wt_idx <= wt_match_idx;
    s3_wt_dropped <= s2_wt_dropped;
    s3_clf_match <= s2_clf_match;
    s3_clf_idx <= clf_match_idx;
    s3_clf_dropped <= s2_clf_dropped;
    s3_tail_valid <= s2_tail_valid;
    s3_tail_entry <= s2_tail_entry;
    s3_alloc_enable <= ctrl.alloc_enable;
    s3_flush_valid <= s2_flush_valid;
    s3_flush_way <= s2_flush_way;
    s3_flush_state <= s2_flush_state;
    s3_flush_tag <= s2_flush_tag;
    s3_flush_more <= s2_flush_more;
  end

  // S3 DECISION

  logic wt_match_live;
  logic wt_dropped_live;
  logic clf_match_live;
  logic clf_dropped_live;
  logic wt_all_busy;
  leave_e leave;
  wait_e leave_wait;
  wait_idx_t leave_wait_idx;
  logic leave_chain;

  assign wt_match_live = s3_wt_match && !wt_retiring[s3_wt_idx];
  assign wt_dropped_live = s3_wt_dropped || (s3_wt_match && wt_retiring[s3_wt_idx]);
  assign clf_match_live = s3_clf_match && !clf_retiring[s3_clf_idx];
  assign clf_dropped_live = s3_clf_dropped || (s3_clf_match && clf_retiring[s3_clf_idx]);

  iny_tag_decide #(
      .Bank(Bank)
  ) u_decide (
      .valid             (s3_valid),
      .op                (s3_op),
      .hit               (s3_hit),
      .hit_way           (s3_hit_way),
      .hit_state         (s3_hit_state),
      .pending           (s3_pending),
      .victim_valid      (s3_victim_valid),
      .victim_way        (s3_victim_way),
      .victim_state      (s3_victim_state),
      .victim_tag        (s3_victim_tag),
      .flush_valid       (s3_flush_valid),
      .flush_way         (s3_flush_way),
      .flush_state       (s3_flush_state),
      .flush_tag         (s3_flush_tag),
      .flush_more        (s3_flush_more),
      .rt_match          (s3_rt_match),
      .rt_idx            (s3_rt_idx),
      .rt_busy           (rt_busy[s3_rt_idx]),
      .rt_go_received    (rt_go_received[s3_rt_idx]),
      .wt_match          (wt_match_live),
      .wt_idx            (s3_wt_idx),
      .wt_dropped        (wt_dropped_live),
      .wt_busy           (wt_busy[s3_wt_idx]),
      .wt_is_evict       (wt_is_evict[s3_wt_idx]),
      .wt_is_dirty       (wt_is_dirty[s3_wt_idx]),
      .wt_req_issued     (wt_req_issued[s3_wt_idx]),
      .wt_pull_committed (wt_pull_committed[s3_wt_idx]),
      .wt_data_left      (wt_data_left[s3_wt_idx]),
      .clf_match         (clf_match_live),
      .clf_idx           (s3_clf_idx),
      .clf_dropped       (clf_dropped_live),
      .tail_valid        (s3_tail_valid),
      .tail_entry        (s3_tail_entry),
      .rt_free_valid     (rt_free_valid),
      .wt_gnt            (wt_alloc_gnt),
      .wt_gnt_idx        (wt_alloc_idx),
      .clf_gnt           (clf_gnt),
      .ctrl              (ctrl),
      .link_active       (link_active),
      .alloc_enable      (s3_alloc_enable),
      .flush_hold        (flush_hold),
      .state_write       (state_write),
      .state_mask        (state_mask),
      .state_data        (state_data),
      .tag_write         (tag_write),
      .rt_alloc_valid    (rt_alloc_valid),
      .rt_alloc          (rt_alloc),
      .rt_retire_valid   (rt_retire_valid),
      .rt_retire_idx     (rt_retire_idx),
      .wt_alloc_valid    (wt_alloc_valid),
      .wt_alloc          (wt_alloc),
      .wt_snoop_valid    (wt_snoop_valid),
      .wt_snoop_idx      (wt_snoop_idx),
      .wt_snoop_cancel   (wt_snoop_cancel),
      .wt_snoop_take_data(wt_snoop_take_data),
      .clf_alloc_valid   (clf_alloc_valid),
      .dop_valid         (dop_valid),
      .dop               (dop),
      .snoop_valid       (snp_result_valid),
      .snoop_result      (snp_result),
      .cmpl_valid        (cmpl_valid),
      .cmpl              (cmpl),
      .flush_result      (flush_result),
      .flush_again       (flush_again),
      .leave             (leave),
      .leave_wait        (leave_wait),
      .leave_wait_idx    (leave_wait_idx),
      .leave_chain       (leave_chain),
      .ev_lookup         (ev_lookup),
      .ev_hit            (ev_hit),
      .ev_miss           (ev_miss),
      .ev_eviction       (ev_eviction)
  );

  assign wt_snoop_uqid   = s3_op.snp_uqid;
  assign clf_alloc_line  = s3_op.line;
  assign clf_alloc_port  = s3_op.port;
  assign clf_alloc_burst = s3_op.burst;

  // REPLAY BUFFER

  logic [2:0] stage_valid;
  set_t stage_set[3];

  assign stage_valid  = {s3_valid, s2_valid, s1_valid};
  assign stage_set[0] = s1_op.set;
  assign stage_set[1] = s2_op.set;
  assign stage_set[2] = s3_op.set;

  // Registered to keep the 64-input AND out of the wake path. A wait that misses a free tracker
  // for one cycle wakes a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_all_busy <= 1'b0;
    end else begin
      wt_all_busy <= (wt_busy == '1);
    end
  end

  iny_tag_replay u_replay (
      .clk            (clk),
      .rst_n          (rst_n),
      .stage_valid    (stage_valid),
      .stage_set      (stage_set),
      .tag_block      (tag_block),
      .tag_block_half (tag_block_half),
      .credit_main    (credit_main),
      .credit_snoop   (credit_snoop),
      .hold_axi       (flush_hold),
      .pick_valid     (pick_valid),
      .pick_op        (pick_op),
      .pick_take      (take_replay),
      .cam_valid      (s1_valid && s1_op.src == SRC_PORT && !s1_op.replay),
      .cam_line       (s1_op.line),
      .tail_valid     (s2_tail_valid),
      .tail_entry     (s2_tail_entry),
      .leave          (s3_valid ? leave : LEAVE_NONE),
      .leave_op       (s3_op),
      .leave_wait     (leave_wait),
      .leave_wait_idx (leave_wait_idx),
      .leave_chain    (leave_chain),
      .leave_tail     (s3_tail_entry),
      .link_active    (link_active),
      .rt_retire_valid(rt_retire_valid),
      .rt_retire_idx  (rt_retire_idx),
      .wt_retiring    (wt_retiring),
      .wt_all_busy    (wt_all_busy),
      .clf_retiring   (clf_retiring),
      .clf_all_busy   (clf_busy == '1),
      .free_count     (free_count),
      .wt_wait_count  (wt_wait_count)
  );

  // FLUSH STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trackers_idle <= 1'b0;
    end else begin
      trackers_idle <= (rt_busy == '0) && (wt_busy == '0);
    end
  end

endmodule
