// S2 of one tag bank: tag compare, victim, tracker matches, the CLFlush request and the S3 lookup register.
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
    input tag_row_t    s2_tag_row,      // registered writes applied, S3 not yet
    input state_word_t s2_state_word,
    input logic        s2_tail_valid,
    input entry_t      s2_tail_entry,

    // S3 op of the set and its decision, for the outcome selects
    input logic        s3_same_set,
    input way_t        s3_way,
    input tag_t        s3_tag,
    input logic        s3_way_write,
    input line_state_e s3_way_state,
    input logic        s3_tag_write,
    input logic        s3_plru_touch,

    // tracker matches from the S1 lookups
    input logic                     rt_match_valid,
    input rd_trk_t                  rt_match_idx,
    input logic                     wt_match_valid,
    input wr_trk_t                  wt_match_idx,
    input logic     [ NumWrTrk-1:0] wt_retiring,
    input logic                     clf_match_valid,
    input clf_trk_t                 clf_match_idx,
    input logic     [NumClfTrk-1:0] clf_retiring,

    // S3 changes forwarded to the op in S2
    input logic       rt_retire_valid,
    input rd_trk_t    rt_retire_idx,
    input logic       rt_alloc_valid,
    input line_addr_t rt_alloc_line,
    input logic       wt_alloc_valid,
    input line_addr_t wt_alloc_line,
    input wr_trk_t    wt_alloc_idx,
    input logic       clf_alloc_valid,
    input line_addr_t clf_alloc_line,
    input logic       park_valid,       // new AXI op takes a replay entry
    input line_addr_t park_line,
    input entry_t     park_entry,
    input logic       free_valid,       // replayed op leaves its entry
    input entry_t     free_entry,

    // CLFlush tracker request for S3
    output logic clf_req,

    /* verilator lint_off UNUSEDSIGNAL */
    input csr_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      link_active,
    input logic      flush_hold,

    output lookup_t s3,
    output logic    s3_tag_may_write,  // the op in S3 may allocate a way and write its tag row
    output logic    wt_new_now,        // the S3 allocation of this cycle is of the S2 line
    output logic    wt_new_last        // the one of the cycle before is
);

  logic s2_hit;
  way_t s2_hit_way;
  line_state_e s2_hit_state;
  logic s2_pending;
  logic s2_victim_valid;
  way_t s2_victim_way;
  line_state_e s2_victim_state;
  line_addr_t s2_victim_line;
  logic s2_flush_valid;
  way_t s2_flush_way;
  line_state_e s2_flush_state;
  line_addr_t s2_flush_line;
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
  iny_tag_outcome #(
      .Bank(Bank)
  ) u_outcome (
      .set          (s2_op.set),
      .tag          (tag_of(s2_op.line)),
      .tag_row      (s2_tag_row),
      .state_word   (s2_state_word),
      .s3_same_set  (s3_same_set),
      .s3_way       (s3_way),
      .s3_tag       (s3_tag),
      .s3_way_write (s3_way_write),
      .s3_way_state (s3_way_state),
      .s3_tag_write (s3_tag_write),
      .s3_plru_touch(s3_plru_touch),
      .hit          (s2_hit),
      .hit_way      (s2_hit_way),
      .hit_state    (s2_hit_state),
      .pending      (s2_pending),
      .victim_valid (s2_victim_valid),
      .victim_way   (s2_victim_way),
      .victim_state (s2_victim_state),
      .victim_line  (s2_victim_line),
      .flush_valid  (s2_flush_valid),
      .flush_way    (s2_flush_way),
      .flush_state  (s2_flush_state),
      .flush_line   (s2_flush_line),
      .flush_more   (s2_flush_more)
  );

  // At most one line leaves per op: the line a flush sweep op found, the line an uncached or flush write
  // hits, or the victim of a miss.
  always_comb begin
    if (s2_op.src == SRC_MAINT) begin
      evict_way   = s2_flush_way;
      evict_state = s2_flush_state;
      evict_line  = s2_flush_line;
    end else if (s2_hit) begin
      evict_way   = s2_hit_way;
      evict_state = s2_hit_state;
      evict_line  = s2_op.line;
    end else begin
      evict_way   = s2_victim_way;
      evict_state = s2_victim_state;
      evict_line  = s2_victim_line;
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

  // S3 CHANGES SINCE THE S1 LOOKUP
  // The lookups of the op in S2 ran in its S1 cycle and miss what S3 did then and does now, so both cycles of S3
  // changes are applied here. The newer one wins.
  logic       rt_retire_last_valid;
  rd_trk_t    rt_retire_last_idx;
  logic       rt_alloc_last_valid;
  line_addr_t rt_alloc_last_line;
  logic       wt_alloc_last_valid;
  line_addr_t wt_alloc_last_line;
  wr_trk_t    wt_alloc_last_idx;
  logic       clf_alloc_last_valid;
  line_addr_t clf_alloc_last_line;
  logic       park_last_valid;
  line_addr_t park_last_line;
  entry_t     park_last_entry;
  logic       free_last_valid;
  entry_t     free_last_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rt_retire_last_valid <= 1'b0;
      rt_alloc_last_valid  <= 1'b0;
      wt_alloc_last_valid  <= 1'b0;
      clf_alloc_last_valid <= 1'b0;
      park_last_valid      <= 1'b0;
      free_last_valid      <= 1'b0;
    end else begin
      rt_retire_last_valid <= rt_retire_valid;
      rt_alloc_last_valid  <= rt_alloc_valid;
      wt_alloc_last_valid  <= wt_alloc_valid;
      clf_alloc_last_valid <= clf_alloc_valid;
      park_last_valid      <= park_valid;
      free_last_valid      <= free_valid;
    end
  end

  always_ff @(posedge clk) begin
    rt_retire_last_idx  <= rt_retire_idx;
    rt_alloc_last_line  <= rt_alloc_line;
    wt_alloc_last_line  <= wt_alloc_line;
    wt_alloc_last_idx   <= wt_alloc_idx;
    clf_alloc_last_line <= clf_alloc_line;
    park_last_line      <= park_line;
    park_last_entry     <= park_entry;
    free_last_entry     <= free_entry;
  end

  logic rt_match_fwd;
  logic wt_match_fwd;
  wr_trk_t wt_idx_fwd;
  logic clf_new;
  logic rt_new;
  logic new_axi;
  logic tail_new_now;
  logic tail_new_last;
  logic tail_valid_fwd;
  entry_t tail_entry_fwd;

  // A retired read tracker leaves the match. One allocated in the window is found through the P state instead.
  assign rt_match_fwd = rt_match_valid &&
      !(rt_retire_valid && rt_retire_idx == rt_match_idx) &&
      !(rt_retire_last_valid && rt_retire_last_idx == rt_match_idx);

  assign wt_new_now = wt_alloc_valid && (wt_alloc_line == s2_op.line);
  assign wt_new_last = wt_alloc_last_valid && (wt_alloc_last_line == s2_op.line);
  assign wt_match_fwd = wt_new_now || wt_new_last || wt_match;
  assign wt_idx_fwd = wt_new_now ? wt_alloc_idx : (wt_new_last ? wt_alloc_last_idx : wt_match_idx);

  // Read and CLFlush trackers taken in the window have no index here, so an AXI op replays and finds them in the
  // CAM. A read without allocation leaves no P state behind to show its tracker.
  assign clf_new = (clf_alloc_valid && (clf_alloc_line == s2_op.line)) ||
      (clf_alloc_last_valid && (clf_alloc_last_line == s2_op.line));
  assign rt_new = (rt_alloc_valid && (rt_alloc_line == s2_op.line)) ||
      (rt_alloc_last_valid && (rt_alloc_last_line == s2_op.line));

  // Only new AXI ops use the replay tail.
  assign new_axi = (s2_op.src == SRC_PORT) && !s2_op.replay;
  assign tail_new_now = new_axi && park_valid && (park_line == s2_op.line);
  assign tail_new_last = new_axi && park_last_valid && (park_last_line == s2_op.line);

  always_comb begin
    tail_valid_fwd = s2_tail_valid && !(free_valid && free_entry == s2_tail_entry) &&
        !(free_last_valid && free_last_entry == s2_tail_entry);
    tail_entry_fwd = s2_tail_entry;
    if (tail_new_now) begin
      tail_valid_fwd = 1'b1;
      tail_entry_fwd = park_entry;
    end else if (tail_new_last) begin
      tail_valid_fwd = 1'b1;
      tail_entry_fwd = park_last_entry;
    end
  end

  // CLFLUSH REQUEST
  // A flush write that finds no line leaving asks for a CLFlush tracker. No port op asks while the whole-cache flush
  // holds allocation. S3 decides on the policy of its own cycle, so after a change it may leave the grant unused, or
  // find no grant and wait in the replay buffer for a free tracker.
  assign policy = (ctrl.clean_policy == CLEAN_EVICT_NO_DATA || ctrl.clean_policy == CLEAN_EVICT) ?
      ctrl.clean_policy : CLEAN_SILENT;

  always_comb begin
    logic hit_clean;
    logic hit_leaves;
    hit_clean = s2_hit && (s2_hit_state == LINE_S || s2_hit_state == LINE_E);
    hit_leaves = (s2_hit && s2_hit_state == LINE_M) || (hit_clean && policy != CLEAN_SILENT);
    clf_req = s2_valid && s2_op.src == SRC_PORT && link_active && !s2_op.inactive && !flush_hold &&
        s2_op.kind == LOP_FLUSH && !hit_leaves && !s2_pending;
  end

  // S3 REGISTER
  // ALLOC_EN is left out because S3 reads it a cycle later, so a miss may write its tag whatever S2 saw.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_tag_may_write <= 1'b0;
    end else begin
      s3_tag_may_write <= s2_valid && s2_op.src == SRC_PORT && (s2_op.kind == LOP_READ || s2_op.kind == LOP_WR_OWN) &&
          !s2_hit;
    end
  end

  always_ff @(posedge clk) begin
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
    s3.rt_match <= rt_match_fwd;
    s3.rt_idx <= rt_match_idx;
    s3.wt_match <= wt_match_fwd;
    s3.wt_idx <= wt_idx_fwd;
    s3.wt_dropped <= wt_dropped && !wt_new_now && !wt_new_last;
    s3.clf_match <= clf_match && !clf_new;
    s3.clf_idx <= clf_match_idx;
    s3.clf_dropped <= clf_dropped;
    s3.trk_fresh <= clf_new || rt_new;
    s3.tail_valid <= tail_valid_fwd;
    s3.tail_entry <= tail_entry_fwd;
  end

endmodule
