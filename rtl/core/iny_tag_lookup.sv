// S2 of one tag bank: tag compare, victim, tracker matches, tracker requests and the S3 lookup register.
module iny_tag_lookup
  import iny_pkg::*;
  import iny_tag_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk,
    input logic rst_n,

    // S2 op and its array rows
    input logic        s2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_op_t    s2_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_row_t    s2_tag_row,
    input state_word_t s2_state_word,
    input logic        s2_tail_valid,
    input entry_t      s2_tail_entry,

    // tracker matches from the S1 lookups
    input logic                     rt_match_valid,
    input rd_trk_t                  rt_match_idx,
    input logic                     wt_match_valid,
    input wr_trk_t                  wt_match_idx,
    input logic     [ NumWrTrk-1:0] wt_retiring,
    input logic                     clf_match_valid,
    input clf_trk_t                 clf_match_idx,
    input logic     [NumClfTrk-1:0] clf_retiring,

    // tracker requests for S3
    output logic wt_alloc_req,
    output logic wt_alloc_req_weak,
    output logic clf_req,

    /* verilator lint_off UNUSEDSIGNAL */
    input csr_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      link_active,
    input logic      flush_hold,

    output lookup_t s3,
    output logic    s3_tag_may_write
);

  logic s2_hit;
  way_t s2_hit_way;
  line_state_e s2_hit_state;
  logic s2_pending;
  logic s2_victim_valid;
  way_t s2_victim_way;
  line_state_e s2_victim_state;
  tag_t s2_victim_tag;
  logic s2_flush_valid;
  way_t s2_flush_way;
  line_state_e s2_flush_state;
  tag_t s2_flush_tag;
  logic s2_flush_more;
  way_t evict_way;
  line_state_e evict_state;
  line_addr_t evict_line;
  logic wt_match;
  logic wt_dropped;
  logic clf_match;
  logic clf_dropped;
  clean_policy_e policy;

  // COMPARE AND VICTIM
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

  // At most one line leaves per op: the line a flush sweep op found, the line an uncached or flush write
  // hits, or the victim of a miss.
  always_comb begin
    if (s2_op.src == SRC_MAINT) begin
      evict_way   = s2_flush_way;
      evict_state = s2_flush_state;
      evict_line  = line_of(bank_t'(Bank), s2_op.set, s2_flush_tag);
    end else if (s2_hit) begin
      evict_way   = s2_hit_way;
      evict_state = s2_hit_state;
      evict_line  = s2_op.line;
    end else begin
      evict_way   = s2_victim_way;
      evict_state = s2_victim_state;
      evict_line  = line_of(bank_t'(Bank), s2_op.set, s2_victim_tag);
    end
  end

  // RETIRED TRACKERS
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
  assign wt_match = wt_match_valid && !wt_retired_since_s1[wt_match_idx];
  assign wt_dropped = wt_match_valid && wt_retired_since_s1[wt_match_idx];
  assign clf_match = clf_match_valid && !clf_retired_since_s1[clf_match_idx];
  assign clf_dropped = clf_match_valid && clf_retired_since_s1[clf_match_idx];

  // TRACKER REQUESTS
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
    if (s2_valid && s2_op.src == SRC_PORT && link_active && !s2_op.inactive && !flush_hold) begin
      if (s2_op.kind == LOP_FLUSH) begin
        wt_alloc_req = hit_leaves;
        clf_req = !hit_leaves && !s2_pending;
      end else if (uncached_write(s2_op.kind, ctrl.alloc_enable) && !(s2_op.kind == LOP_WR_OWN && hit_owned)) begin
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

  // S3 REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_tag_may_write <= 1'b0;
    end else begin
      s3_tag_may_write <= s2_valid && s2_op.src == SRC_PORT && (s2_op.kind == LOP_READ || s2_op.kind == LOP_WR_OWN) &&
          !s2_hit && ctrl.alloc_enable;
    end
  end

  always_ff @(posedge clk) begin
    s3.tag_row <= s2_tag_row;
    s3.hit <= s2_hit;
    s3.hit_way <= s2_hit_way;
    s3.hit_state <= s2_hit_state;
    s3.pending <= s2_pending;
    s3.victim_valid <= s2_victim_valid;
    s3.victim_way <= s2_victim_way;
    s3.victim_state <= s2_victim_state;
    s3.flush_valid <= s2_flush_valid;
    s3.flush_more <= s2_flush_more;
    s3.evict_way <= evict_way;
    s3.evict_state <= evict_state;
    s3.evict_line <= evict_line;
    for (int w = 0; w < NumWays; w++) s3.m_ways[w] <= (state_of(s2_state_word, way_t'(w)) == LINE_M);
    s3.rt_match <= rt_match_valid;
    s3.rt_idx <= rt_match_idx;
    s3.wt_match <= wt_match;
    s3.wt_idx <= wt_match_idx;
    s3.wt_dropped <= wt_dropped;
    s3.clf_match <= clf_match;
    s3.clf_idx <= clf_match_idx;
    s3.clf_dropped <= clf_dropped;
    s3.tail_valid <= s2_tail_valid;
    s3.tail_entry <= s2_tail_entry;
    s3.alloc_enable <= ctrl.alloc_enable;
  end

endmodule
