// One tag bank: pipeline registers, tag and state arrays, tracker lookups and the stage units around them.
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
    input  logic       [RdTrkPerBank-1:0] rt_orphaned,
    input  logic       [RdTrkPerBank-1:0] rt_at_limit,
    input  logic       [RdTrkPerBank-1:0] rt_data_done,
    input  rt_change_t                    rt_change,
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
    input  logic       [NumWrTrk-1:0] wt_orphaned,
    input  wt_change_t                wt_change,
    output logic                      wt_held_write_valid,
    output logic                      wt_held_victim_valid,
    output logic                      wt_write_want,
    input  logic                      wt_refill_write,
    input  logic                      wt_refill_victim,
    input  wr_trk_t                   wt_refill_idx,
    input  logic                      wt_held_drop,
    output logic                      wt_alloc_valid,
    output wr_trk_t                   wt_alloc_idx,
    output wr_alloc_t                 wt_alloc,
    output logic                      wt_return_valid,
    output wr_trk_t                   wt_return_idx,
    output logic                      wt_weak_want,
    output logic                      wt_weak_slot_valid,
    input  logic                      wt_weak_grant,
    input  logic                      wt_weak_recall,
    output logic                      wt_weak_return,
    output logic                      wt_snoop_valid,
    output wr_trk_t                   wt_snoop_idx,
    output logic                      wt_snoop_cancel,
    output logic                      wt_snoop_take_data,
    output uqid_t                     wt_snoop_uqid,

    // snoops
    input  logic          snp_op_valid,
    input  snoop_op_t     snp_op,
    input  logic          snp_next_valid,
    input  logic          snp_next_half,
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
    input  logic       [NumClfTrk-1:0] clf_orphaned,
    output logic                       clf_req,
    input  logic                       clf_gnt,
    output logic                       clf_alloc_valid,
    output line_addr_t                 clf_alloc_line,
    output port_t                      clf_alloc_port,
    output burst_t                     clf_alloc_burst,
    output logic                       trackers_idle,
    output logic                       sweep_lost,
    output line_addr_t                 sweep_lost_line,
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
  logic s2_tail_valid;
  entry_t s2_tail_entry;

  // S3 lookup results and tracker flags
  lookup_t s3;
  logic wt_new_now;
  logic wt_new_last;
  logic wt_match_s3;
  logic wt_dropped_s3;
  logic clf_match_s3;
  logic clf_dropped_s3;
  rt_flags_t rt_flags;
  wt_flags_t wt_flags;
  logic clf_orphaned_s3;
  logic replay_park;
  entry_t replay_park_entry;
  logic replay_free;
  logic w_tag_write;
  logic w_tag_half;
  logic s3_tag_may_write;

  // S0 ARBITRATION

  logic credit_main;
  logic credit_snoop;
  logic tag_block;
  logic tag_block_half;
  logic pick_valid;
  logic pick_snoop;
  logic pick_take;
  bank_op_t pick_op;
  logic snoop_waiting;
  entry_count_t free_count;
  logic write_entry_valid;
  wr_trk_t write_entry_idx;
  logic victim_valid_q;
  wr_trk_t victim_entry_idx;
  logic victim_entry_valid;
  logic weak_slot_usable;
  logic claim_write;
  logic claim_slot;
  logic weak_head;
  logic weak_ready;
  logic write_head;
  logic write_ready;
  logic write_back;
  logic s3_return;
  logic victim_take;
  logic slot_return;
  /* verilator lint_off UNUSEDSIGNAL */
  logic claim_missing;  // read by the bound checker only
  /* verilator lint_on UNUSEDSIGNAL */
  logic s0_valid;
  logic s0_reads_tags;
  bank_op_t s0_op;
  logic sweep_redo_valid;
  set_t sweep_redo_set;
  logic sweep_redo_take;
  logic sweep_room;

  iny_tag_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_valid       (port_valid),
      .port_op          (port_op),
      .port_ready       (port_ready),
      .install_valid    (rt_install_valid),
      .install          (rt_install),
      .install_ready    (rt_install_ready),
      .snoop_valid      (snp_op_valid),
      .snoop            (snp_op),
      .snoop_ready      (snp_op_ready),
      .snoop_next_valid (snp_next_valid),
      .snoop_next_half  (snp_next_half),
      .maint_valid      (maint_op_valid),
      .maint            (maint_op),
      .maint_ready      (maint_op_ready),
      .sweep_redo_valid (sweep_redo_valid),
      .sweep_redo_set   (sweep_redo_set),
      .sweep_redo_take  (sweep_redo_take),
      .sweep_room       (sweep_room),
      .pick_valid       (pick_valid),
      .pick_snoop       (pick_snoop),
      .pick_op          (pick_op),
      .pick_take        (pick_take),
      .snoop_waiting    (snoop_waiting),
      .s1_valid         (s1_valid),
      .s2_valid         (s2_valid),
      .s3_valid         (s3_valid),
      .s1_op            (s1_op),
      .s2_op            (s2_op),
      .s3_op            (s3_op),
      .w_tag_write      (w_tag_write),
      .w_tag_half       (w_tag_half),
      .s3_tag_may_write (s3_tag_may_write),
      .dop_valid        (dop_valid),
      .dop_credit       (dop_credit),
      .free_count       (free_count),
      .alloc_enable     (ctrl.alloc_enable),
      .flush_hold       (flush_hold),
      .link_active      (link_active),
      .write_entry_valid(write_entry_valid),
      .write_entry_idx  (write_entry_idx),
      .weak_slot_valid  (weak_slot_usable),
      .claim_write      (claim_write),
      .claim_slot       (claim_slot),
      .weak_head        (weak_head),
      .write_head       (write_head),
      .credit_main      (credit_main),
      .credit_snoop     (credit_snoop),
      .tag_block        (tag_block),
      .tag_block_half   (tag_block_half),
      .s0_valid         (s0_valid),
      .s0_op            (s0_op),
      .s0_reads_tags    (s0_reads_tags)
  );

  // HELD WRITE ENTRIES AND WEAK SLOT
  iny_tag_held u_held (
      .clk           (clk),
      .rst_n         (rst_n),
      .refill_write  (wt_refill_write),
      .refill_victim (wt_refill_victim),
      .refill_idx    (wt_refill_idx),
      .held_drop     (wt_held_drop),
      .write_valid   (write_entry_valid),
      .write_idx     (write_entry_idx),
      .victim_valid  (victim_valid_q),
      .victim_idx    (victim_entry_idx),
      .slot_valid    (wt_weak_slot_valid),
      .slot_usable   (weak_slot_usable),
      .claim_write   (claim_write),
      .claim_slot    (claim_slot),
      .victim_take   (victim_take),
      .write_waiting (write_head || write_ready),
      .return_s3     (s3_return),
      .write_want    (wt_write_want),
      .write_back    (write_back),
      .weak_waiting  (weak_head || weak_ready),
      .weak_grant    (wt_weak_grant),
      .weak_recall   (wt_weak_recall),
      .slot_return_s3(slot_return),
      .weak_want     (wt_weak_want),
      .weak_return   (wt_weak_return)
  );

  assign wt_held_write_valid  = write_entry_valid;
  assign wt_held_victim_valid = victim_valid_q;
  // The abort frees every held entry in its own cycle, so S3 must not take one then.
  assign victim_entry_valid   = victim_valid_q && !wt_held_drop;

  // ARRAYS AND WRITE STAGE
  logic state_write;
  state_word_t state_mask;
  state_word_t state_data;
  logic tag_write;
  tag_row_t tag_wdata;
  tag_row_t s2_tag_fwd;
  state_word_t s2_state_fwd;
  tag_row_t s3_tag_row;
  logic s3_invalidate;
  way_vec_t sweep_keep_ways;

  always_comb begin
    tag_wdata = s3_tag_row;
    tag_wdata[s3.victim_way*TagW+:TagW] = tag_of(s3_op.line);
  end

  iny_tag_arrays u_arrays (
      .clk          (clk),
      .rst_n        (rst_n),
      .s0_valid     (s0_valid),
      .s0_reads_tags(s0_reads_tags),
      .s0_set       (s0_op.set),
      .s1_set       (s1_op.set),
      .s2_set       (s2_op.set),
      .s3_set       (s3_op.set),
      .state_write  (state_write),
      .state_mask   (state_mask),
      .state_data   (state_data),
      .tag_write    (tag_write),
      .tag_wdata    (tag_wdata),
      .s3_clear     (s3_invalidate),
      .s3_keep_ways (sweep_keep_ways),
      .s2_tag_row   (s2_tag_fwd),
      .s2_state_word(s2_state_fwd),
      .s3_tag_row   (s3_tag_row),
      .w_tag_write  (w_tag_write),
      .w_tag_half   (w_tag_half)
  );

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

  // A link abort takes back the entries claimed by ops in flight, which then neither allocate nor return them.
  always_ff @(posedge clk) begin
    s1_op <= s0_op;
    s2_op <= s1_op;
    s3_op <= s2_op;
    if (wt_held_drop) begin
      s1_op.claim <= 1'b0;
      s1_op.claim_weak <= 1'b0;
      s2_op.claim <= 1'b0;
      s2_op.claim_weak <= 1'b0;
      s3_op.claim <= 1'b0;
      s3_op.claim_weak <= 1'b0;
    end
  end

  assign s1_searches = s1_valid && (s1_op.src == SRC_PORT || s1_op.src == SRC_SNOOP);
  assign rt_lookup_valid = s1_searches;
  assign rt_lookup_line = s1_op.line;
  assign wt_lookup_valid = s1_searches;
  assign wt_lookup_line = s1_op.line;
  assign clf_lookup_valid = s1_searches;
  assign clf_lookup_line = s1_op.line;

  // S3 WRITE FOR THE OUTCOME SELECTS
  // The way S3 can write and the set match come from registers. Only the four selects below come from the decision.
  logic s3_same_set;
  way_t s3_way;
  logic way_write;
  line_state_e way_state;
  logic plru_write;

  assign s3_same_set = s3_valid && (s3_op.set == s2_op.set);
  assign s3_way = (s3_op.src == SRC_INSTALL) ? s3_op.way : s3.evict_way;

  // S2 COMPARE AND TRACKER REQUESTS
  iny_tag_lookup #(
      .Bank(Bank)
  ) u_lookup (
      .clk             (clk),
      .rst_n           (rst_n),
      .s2_valid        (s2_valid),
      .s2_op           (s2_op),
      .s2_tag_row      (s2_tag_fwd),
      .s2_state_word   (s2_state_fwd),
      .s2_tail_valid   (s2_tail_valid),
      .s2_tail_entry   (s2_tail_entry),
      .s3_same_set     (s3_same_set),
      .s3_way          (s3_way),
      .s3_tag          (tag_of(s3_op.line)),
      .s3_way_write    (way_write),
      .s3_way_state    (way_state),
      .s3_tag_write    (tag_write),
      .s3_plru_touch   (plru_write),
      .rt_match_valid  (rt_match_valid),
      .rt_match_idx    (rt_match_idx),
      .wt_match_valid  (wt_match_valid),
      .wt_match_idx    (wt_match_idx),
      .wt_retiring     (wt_retiring),
      .clf_match_valid (clf_match_valid),
      .clf_match_idx   (clf_match_idx),
      .clf_retiring    (clf_retiring),
      .rt_retire_valid (rt_retire_valid),
      .rt_retire_idx   (rt_retire_idx),
      .rt_alloc_valid  (rt_alloc_valid),
      .rt_alloc_line   (rt_alloc.line),
      .wt_alloc_valid  (wt_alloc_valid),
      .wt_alloc_line   (wt_alloc.line),
      .wt_alloc_idx    (wt_alloc_idx),
      .clf_alloc_valid (clf_alloc_valid),
      .clf_alloc_line  (s3_op.line),
      .park_valid      (replay_park),
      .park_line       (s3_op.line),
      .park_entry      (replay_park_entry),
      .free_valid      (replay_free),
      .free_entry      (s3_op.entry),
      .clf_req         (clf_req),
      .ctrl            (ctrl),
      .link_active     (link_active),
      .flush_hold      (flush_hold),
      .s3              (s3),
      .s3_tag_may_write(s3_tag_may_write),
      .wt_new_now      (wt_new_now),
      .wt_new_last     (wt_new_last)
  );

  // TRACKER FLAGS
  iny_tag_flags u_flags (
      .clk               (clk),
      .rst_n             (rst_n),
      .rt_match_idx      (rt_match_idx),
      .wt_match_idx      (wt_match_idx),
      .wt_new_now        (wt_new_now),
      .wt_new_last       (wt_new_last),
      .wt_alloc_opcode   (wt_alloc.opcode),
      .rt_busy           (rt_busy),
      .rt_go_received    (rt_go_received),
      .rt_orphaned       (rt_orphaned),
      .rt_at_limit       (rt_at_limit),
      .rt_data_done      (rt_data_done),
      .rt_change         (rt_change),
      .wt_busy           (wt_busy),
      .wt_is_evict       (wt_is_evict),
      .wt_is_dirty       (wt_is_dirty),
      .wt_req_issued     (wt_req_issued),
      .wt_pull_committed (wt_pull_committed),
      .wt_data_left      (wt_data_left),
      .wt_orphaned       (wt_orphaned),
      .wt_change         (wt_change),
      .clf_retiring      (clf_retiring),
      .clf_orphaned      (clf_orphaned),
      .wt_snoop_valid    (wt_snoop_valid),
      .wt_snoop_take_data(wt_snoop_take_data),
      .wt_snoop_idx      (wt_snoop_idx),
      .s3                (s3),
      .wt_match          (wt_match_s3),
      .wt_dropped        (wt_dropped_s3),
      .clf_match         (clf_match_s3),
      .clf_dropped       (clf_dropped_s3),
      .rt_flags          (rt_flags),
      .wt_flags          (wt_flags),
      .clf_orphaned_now  (clf_orphaned_s3)
  );

  // S3 DECISION
  logic s3_claim;
  leave_e leave;
  wait_e leave_wait;
  wait_idx_t leave_wait_idx;
  logic leave_chain;
  logic leave_fail;

  assign s3_claim = s3_op.claim && !wt_held_drop;

  iny_tag_decide u_decide (
      .valid             (s3_valid),
      .op                (s3_op),
      .hit               (s3.hit),
      .hit_way           (s3.hit_way),
      .hit_state         (s3.hit_state),
      .pending           (s3.pending),
      .victim_valid      (s3.victim_valid),
      .victim_way        (s3.victim_way),
      .victim_state      (s3.victim_state),
      .flush_valid       (s3.flush_valid),
      .flush_more        (s3.flush_more),
      .evict_way         (s3.evict_way),
      .evict_state       (s3.evict_state),
      .evict_line        (s3.evict_line),
      .rt_match          (s3.rt_match),
      .rt_idx            (s3.rt_idx),
      .rt_busy           (rt_flags.busy),
      .rt_go_received    (rt_flags.go_received),
      .rt_orphaned       (rt_flags.orphaned),
      .wt_match          (wt_match_s3),
      .wt_idx            (s3.wt_idx),
      .wt_dropped        (wt_dropped_s3),
      .wt_busy           (wt_flags.busy),
      .wt_is_evict       (wt_flags.is_evict),
      .wt_is_dirty       (wt_flags.is_dirty),
      .wt_req_issued     (wt_flags.req_issued),
      .wt_pull_committed (wt_flags.pull_committed),
      .wt_data_left      (wt_flags.data_left),
      .wt_orphaned       (wt_flags.orphaned),
      .clf_match         (clf_match_s3),
      .clf_idx           (s3.clf_idx),
      .clf_dropped       (clf_dropped_s3),
      .clf_orphaned      (clf_orphaned_s3),
      .trk_fresh         (s3.trk_fresh),
      .tail_valid        (s3.tail_valid),
      .tail_entry        (s3.tail_entry),
      .keep_ways         (sweep_keep_ways),
      .rt_free_valid     (rt_free_valid),
      .claim             (s3_claim),
      .claim_idx         (s3_op.claim_idx),
      .claim_weak        (s3_claim && s3_op.claim_weak),
      .victim_entry_valid(victim_entry_valid),
      .victim_entry_idx  (victim_entry_idx),
      .clf_gnt           (clf_gnt),
      .ctrl              (ctrl),
      .link_active       (link_active),
      .flush_hold        (flush_hold),
      .state_write       (state_write),
      .state_mask        (state_mask),
      .state_data        (state_data),
      .tag_write         (tag_write),
      .way_write         (way_write),
      .way_state         (way_state),
      .plru_write        (plru_write),
      .rt_alloc_valid    (rt_alloc_valid),
      .rt_alloc          (rt_alloc),
      .rt_retire_valid   (rt_retire_valid),
      .rt_retire_idx     (rt_retire_idx),
      .wt_alloc_valid    (wt_alloc_valid),
      .wt_alloc_idx      (wt_alloc_idx),
      .wt_alloc          (wt_alloc),
      .victim_take       (victim_take),
      .return_valid      (s3_return),
      .slot_return       (slot_return),
      .claim_missing     (claim_missing),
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
      .leave_fail        (leave_fail),
      .ev_lookup         (ev_lookup),
      .ev_hit            (ev_hit),
      .ev_miss           (ev_miss),
      .ev_eviction       (ev_eviction)
  );

  assign wt_snoop_uqid   = s3_op.snp_uqid;
  assign wt_return_valid = s3_return || write_back;
  assign wt_return_idx   = s3_return ? s3_op.claim_idx : write_entry_idx;
  assign clf_alloc_line  = s3_op.line;
  assign clf_alloc_port  = s3_op.port;
  assign clf_alloc_burst = s3_op.burst;

  // REPLAY BUFFER
  iny_tag_replay u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .tag_block         (tag_block),
      .tag_block_half    (tag_block_half),
      .credit_main       (credit_main),
      .credit_snoop      (credit_snoop),
      .hold_axi          (flush_hold),
      .alloc_enable      (ctrl.alloc_enable),
      .write_entry_valid (write_entry_valid),
      .weak_slot_valid   (weak_slot_usable),
      .pick_valid        (pick_valid),
      .pick_snoop        (pick_snoop),
      .pick_op           (pick_op),
      .pick_take         (pick_take),
      .snoop_waiting     (snoop_waiting),
      .weak_ready        (weak_ready),
      .write_ready       (write_ready),
      .cam_valid         (s1_valid && s1_op.src == SRC_PORT && !s1_op.replay),
      .cam_line          (s1_op.line),
      .tail_valid        (s2_tail_valid),
      .tail_entry        (s2_tail_entry),
      .leave             (s3_valid ? leave : LEAVE_NONE),
      .leave_op          (s3_op),
      .leave_wait        (leave_wait),
      .leave_wait_idx    (leave_wait_idx),
      .leave_chain       (leave_chain),
      .leave_tail        (s3.tail_entry),
      .leave_fail        (leave_fail),
      .link_active       (link_active),
      .rt_retire_valid   (rt_retire_valid),
      .rt_retire_idx     (rt_retire_idx),
      .rt_orphaned       (rt_orphaned),
      .rt_free_valid     (rt_free_valid),
      .wt_retiring       (wt_retiring),
      .wt_orphaned       (wt_orphaned),
      .victim_entry_valid(victim_entry_valid),
      .clf_retiring      (clf_retiring),
      .clf_orphaned      (clf_orphaned),
      .clf_all_busy      (clf_busy == '1),
      .free_count        (free_count),
      .park_tail         (replay_park),
      .park_entry        (replay_park_entry),
      .free_event        (replay_free)
  );

  // RECOVERY SWEEP

  logic [2:0] stage_invalidate;
  logic sweep_busy;

  function automatic logic invalidate_op(logic in_stage, op_src_e src, mop_kind_e mop);
    return in_stage && (src == SRC_MAINT) && (mop == MOP_INVALIDATE);
  endfunction

  assign s3_invalidate = stage_invalidate[2];
  assign stage_invalidate = {
    invalidate_op(s3_valid, s3_op.src, s3_op.mop),
    invalidate_op(s2_valid, s2_op.src, s2_op.mop),
    invalidate_op(s1_valid, s1_op.src, s1_op.mop)
  };

  iny_tag_sweep #(
      .Bank(Bank)
  ) u_sweep (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_active     (link_active),
      .redo_valid      (sweep_redo_valid),
      .redo_set        (sweep_redo_set),
      .redo_take       (sweep_redo_take),
      .maint_take      (maint_op_ready && maint_op.kind == MOP_INVALIDATE),
      .room            (sweep_room),
      .stage_invalidate(stage_invalidate),
      .s3_invalidate   (s3_invalidate),
      .s3_set          (s3_op.set),
      .s3_m_ways       (s3.m_ways),
      .s3_tag_row      (s3_tag_row),
      .keep_ways       (sweep_keep_ways),
      .lost            (sweep_lost),
      .lost_line       (sweep_lost_line),
      .busy            (sweep_busy)
  );

  // TRACKER AND SWEEP STATUS
  // The recovery ends on this flag, so it stays low while a swept set is still to be cleared.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trackers_idle <= 1'b0;
    end else begin
      trackers_idle <= (rt_busy == '0) && (wt_busy == '0) && !sweep_busy;
    end
  end

endmodule
