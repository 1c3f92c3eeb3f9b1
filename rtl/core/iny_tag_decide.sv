// S3 decision of one tag bank: what each op does to the line, the trackers, the data bank and the replay buffer.
module iny_tag_decide
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pipeline op and the control word carry fields for other stages and units.
    input bank_op_t op,
    /* verilator lint_on UNUSEDSIGNAL */

    // lookup from S2
    input logic        hit,           // line in S, E or M
    input way_t        hit_way,
    input line_state_e hit_state,
    input logic        pending,       // line in P
    input logic        victim_valid,
    input way_t        victim_way,
    input line_state_e victim_state,
    input logic        flush_valid,   // maintenance flush: some way holds a line
    input logic        flush_more,
    input way_t        evict_way,     // flush line, else hit line, else victim
    input line_state_e evict_state,
    input line_addr_t  evict_line,

    // same-line trackers with their live flags
    input logic     rt_match,
    input rd_trk_t  rt_idx,
    input logic     rt_busy,
    input logic     rt_go_received,
    input logic     rt_orphaned,
    input logic     wt_match,
    input wr_trk_t  wt_idx,
    input logic     wt_dropped,         // matched tracker retired in flight
    input logic     wt_busy,
    input logic     wt_is_evict,
    input logic     wt_is_dirty,
    input logic     wt_req_issued,
    input logic     wt_pull_committed,
    input logic     wt_data_left,
    input logic     wt_orphaned,
    input logic     clf_match,
    input clf_trk_t clf_idx,
    input logic     clf_dropped,
    input logic     clf_orphaned,
    input logic     trk_fresh,          // tracker of the line taken since S1, not in the match
    input logic     tail_valid,         // older parked op of the line
    input entry_t   tail_entry,
    input way_vec_t keep_ways,          // recovery sweep: M ways left for the next pass

    // resources
    input logic    rt_free_valid,
    input logic    claim,               // write entry claimed in S0, still held
    input wr_trk_t claim_idx,
    input logic    claim_weak,          // weak slot claimed with it
    input logic    victim_entry_valid,  // victim register of the bank
    input wr_trk_t victim_entry_idx,
    input logic    clf_gnt,

    /* verilator lint_off UNUSEDSIGNAL */
    input csr_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_active,
    input logic flush_hold,

    // array writes
    output logic        state_write,
    output state_word_t state_mask,
    output state_word_t state_data,
    output logic        tag_write,    // new tag into victim_way
    output logic        way_write,    // one way's state, that of evict_way or of an install's way
    output line_state_e way_state,
    output logic        plru_write,   // touch of evict_way

    // trackers
    output logic      rt_alloc_valid,
    output rd_alloc_t rt_alloc,
    output logic      rt_retire_valid,
    output rd_trk_t   rt_retire_idx,
    output logic      wt_alloc_valid,
    output wr_trk_t   wt_alloc_idx,
    output wr_alloc_t wt_alloc,
    output logic      victim_take,
    output logic      return_valid,        // claimed entry given back unused
    output logic      slot_return,         // claimed weak slot given back unused
    output logic      claim_missing,       // a write reached an allocation without its claim
    output logic      wt_snoop_valid,
    output wr_trk_t   wt_snoop_idx,
    output logic      wt_snoop_cancel,
    output logic      wt_snoop_take_data,
    output logic      clf_alloc_valid,

    // results
    output logic          dop_valid,
    output data_op_t      dop,
    output logic          snoop_valid,
    output snoop_result_t snoop_result,
    output logic          cmpl_valid,
    output completion_t   cmpl,
    output logic          flush_result,
    output logic          flush_again,

    // replay buffer
    output leave_e    leave,
    output wait_e     leave_wait,
    output wait_idx_t leave_wait_idx,
    output logic      leave_chain,
    output logic      leave_fail,      // parks behind the line and saw its tracker orphaned

    // perf events
    output logic ev_lookup,
    output logic ev_hit,
    output logic ev_miss,
    output logic ev_eviction
);

  clean_policy_e policy;
  logic victim_present;
  logic hit_clean;
  logic hit_leaves;
  logic evict;
  logic evict_present;
  logic evict_leaves;
  logic evict_has_data;
  logic rt_conflict;
  logic wt_conflict;
  logic write_class;
  logic hit_owned;
  logic own_as_strong;
  logic strong_class;
  logic uncached_class;
  logic park_behind;
  logic orphan_match;
  logic install_abort;
  logic use_claim;  // the allocation takes the claimed entry, else the victim entry

  // line state and PLRU updates merged into one masked write
  way_t way_index;
  way_t plru_way;
  logic clear_set;

  // CLEAN VICTIM POLICY
  // Every CTRL field is read in the decision cycle, so one decision follows one register value.
  assign policy = (ctrl.clean_policy == CLEAN_EVICT_NO_DATA || ctrl.clean_policy == CLEAN_EVICT) ?
      ctrl.clean_policy : CLEAN_SILENT;

  // EVICTED LINE
  assign evict_present = (evict_state == LINE_S) || (evict_state == LINE_E) || (evict_state == LINE_M);
  assign evict_leaves = (evict_state == LINE_M) || (evict_present && policy != CLEAN_SILENT);
  assign evict_has_data = (evict_state == LINE_M) || (evict_present && policy == CLEAN_EVICT);

  assign victim_present = (victim_state == LINE_S) || (victim_state == LINE_E) || (victim_state == LINE_M);
  assign hit_clean = hit && (hit_state == LINE_S || hit_state == LINE_E);
  assign hit_leaves = hit && evict_leaves;

  assign rt_conflict = rt_match && rt_busy;
  assign wt_conflict = wt_match && wt_busy;
  assign write_class = (op.kind == LOP_WR_OWN) || (op.kind == LOP_WR_WEAK) || (op.kind == LOP_WR_STRONG);

  // With allocation disabled an ownership write that would need a fill goes out as a strong write.
  assign hit_owned = hit && (hit_state == LINE_M || hit_state == LINE_E);
  assign own_as_strong = (op.kind == LOP_WR_OWN) && !ctrl.alloc_enable && !hit_owned;
  assign strong_class = (op.kind == LOP_WR_STRONG) || own_as_strong;
  assign uncached_class = (op.kind == LOP_WR_WEAK) || strong_class;

  // An op behind an older parked op of the line keeps its place, even when the tracker is orphaned.
  assign park_behind = !op.replay && tail_valid;
  assign orphan_match = (rt_conflict && rt_orphaned) || (wt_conflict && wt_orphaned) || (clf_match && clf_orphaned);

  assign install_abort = op.aborted || !link_active;

  // SNOOP ANSWER
  logic snoop_answer;
  logic snoop_park;
  d2h_rsp_op_e snoop_rsp;
  snoop_src_e snoop_source;
  logic snoop_array_data;
  logic snoop_wt;
  logic snoop_wt_cancel;
  logic snoop_wt_take_data;
  logic snoop_way_write;
  line_state_e snoop_way_state;

  iny_tag_decide_snoop u_snoop (
      .opcode           (op.snp_opcode),
      .link_active      (link_active),
      .hit              (hit),
      .hit_state        (hit_state),
      .clf_match        (clf_match),
      .rt_conflict      (rt_conflict),
      .rt_go_received   (rt_go_received),
      .wt_conflict      (wt_conflict),
      .wt_is_evict      (wt_is_evict),
      .wt_is_dirty      (wt_is_dirty),
      .wt_req_issued    (wt_req_issued),
      .wt_pull_committed(wt_pull_committed),
      .wt_data_left     (wt_data_left),
      .answer           (snoop_answer),
      .park             (snoop_park),
      .rsp              (snoop_rsp),
      .source           (snoop_source),
      .array_data       (snoop_array_data),
      .wt_snoop         (snoop_wt),
      .wt_cancel        (snoop_wt_cancel),
      .wt_take_data     (snoop_wt_take_data),
      .way_write        (snoop_way_write),
      .way_state        (snoop_way_state)
  );

  always_comb begin
    way_write = 1'b0;
    way_index = '0;
    way_state = LINE_I;
    plru_write = 1'b0;
    plru_way = '0;
    clear_set = 1'b0;
    evict = 1'b0;
    tag_write = 1'b0;
    rt_alloc_valid = 1'b0;
    rt_alloc = '0;
    rt_retire_valid = 1'b0;
    rt_retire_idx = op.rd_trk;
    wt_alloc_valid = 1'b0;
    wt_alloc = '0;
    use_claim = 1'b0;
    claim_missing = 1'b0;
    wt_snoop_valid = 1'b0;
    wt_snoop_idx = wt_idx;
    wt_snoop_cancel = 1'b0;
    wt_snoop_take_data = 1'b0;
    clf_alloc_valid = 1'b0;
    flush_result = 1'b0;
    flush_again = 1'b0;
    dop_valid = 1'b0;
    dop = '0;
    dop.line = op.line;
    dop.set = op.set;
    dop.port = op.port;
    dop.rob_slot = op.rob_slot;
    dop.wbuf_idx = op.wbuf_idx;
    dop.full = op.full;
    dop.snp_trk = op.snp_trk;
    snoop_valid = 1'b0;
    snoop_result = '0;
    snoop_result.snp_trk = op.snp_trk;
    snoop_result.rsp = RSP_I_HIT_I;
    snoop_result.source = SNP_SRC_NONE;
    snoop_result.waited = op.replay;
    cmpl_valid = 1'b0;
    cmpl = '0;
    cmpl.port = op.port;
    cmpl.burst = op.burst;
    cmpl.weak_write = (op.kind == LOP_WR_WEAK);
    leave = LEAVE_NONE;
    leave_wait = WAIT_NONE;
    leave_wait_idx = '0;
    leave_chain = 1'b0;
    leave_fail = 1'b0;
    ev_eviction = 1'b0;

    if (valid) begin
      unique case (op.src)

        // AXI LINE OPERATIONS
        SRC_PORT: begin
          leave = LEAVE_DONE;

          if (!link_active || op.inactive || (orphan_match && !park_behind)) begin
            // Link down, accepted before activation or orphaned tracker: answer with an error and
            // allocate nothing.
            if (op.kind == LOP_READ) begin
              dop_valid = 1'b1;
              dop.kind  = DOP_ERROR_PORT;
            end else begin
              cmpl_valid = 1'b1;
              cmpl.error = 1'b1;
              if (write_class) begin
                dop_valid = 1'b1;
                dop.kind  = DOP_RELEASE;
              end
            end

          end else if (park_behind) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_ENTRY;
            leave_chain = 1'b1;
            leave_fail = orphan_match;
            leave_wait_idx = wait_idx_t'(tail_entry);

          end else if (rt_conflict) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_RT;
            leave_wait_idx = wait_idx_t'(rt_idx);

          end else if (wt_dropped || clf_dropped || trk_fresh) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_NONE;

          end else if (wt_conflict) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_WT;
            leave_wait_idx = wait_idx_t'(wt_idx);

          end else if (clf_match) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_CLF;
            leave_wait_idx = wait_idx_t'(clf_idx);

          end else if (pending) begin
            // Fill pending with no tracker found: wait for the bank's next install.
            leave = LEAVE_PARK;
            leave_wait = WAIT_RT_FREE;

          end else if (flush_hold && !(op.kind == LOP_READ && hit) && !(op.kind == LOP_WR_OWN && hit_owned)) begin
            // No tracker is taken during a whole-cache flush, and the replay pick holds the entry until it ends.
            leave = LEAVE_PARK;
            leave_wait = WAIT_NONE;

          end else if (op.kind == LOP_READ && hit) begin
            plru_write = 1'b1;
            plru_way = hit_way;
            dop_valid = 1'b1;
            dop.kind = DOP_READ_PORT;
            dop.way = hit_way;

          end else if (op.kind == LOP_WR_OWN && hit_owned) begin
            way_write = 1'b1;
            way_index = hit_way;
            way_state = LINE_M;
            plru_write = 1'b1;
            plru_way = hit_way;
            dop_valid = 1'b1;
            dop.kind = DOP_WRITE_PORT;
            dop.way = hit_way;
            cmpl_valid = 1'b1;

          end else if (op.kind == LOP_WR_OWN && hit && ctrl.alloc_enable) begin
            // Upgrade of an S copy: the way goes to P and keeps its tag.
            if (!rt_free_valid) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_RT_ALLOC;
            end else begin
              ev_eviction = 1'b1;
              way_write = 1'b1;
              way_index = hit_way;
              way_state = LINE_P;
              plru_write = 1'b1;
              plru_way = hit_way;
              rt_alloc_valid = 1'b1;
              rt_alloc.opcode = op.full ? D2H_RD_OWN_NO_DATA : D2H_RD_OWN;
              rt_alloc.way = hit_way;
            end

          end else if (op.kind == LOP_READ && !ctrl.alloc_enable) begin
            // Miss without allocation: RdShared, and the install only forwards the line.
            if (!rt_free_valid) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_RT_ALLOC;
            end else begin
              rt_alloc_valid = 1'b1;
              rt_alloc.no_allocate = 1'b1;
              rt_alloc.opcode = D2H_RD_SHARED;
            end

          end else if (op.kind == LOP_READ || (op.kind == LOP_WR_OWN && !own_as_strong)) begin
            // Miss: P in the victim way, read tracker, and the victim leaves.
            if (!victim_valid) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_RT_FREE;
            end else if (!rt_free_valid) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_RT_ALLOC;
            end else if (evict_leaves && !victim_entry_valid) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_WT_FREE;
            end else begin
              ev_eviction = victim_present;
              evict = 1'b1;
              tag_write = 1'b1;
              way_write = 1'b1;
              way_index = victim_way;
              way_state = LINE_P;
              plru_write = 1'b1;
              plru_way = victim_way;
              rt_alloc_valid = 1'b1;
              rt_alloc.way = victim_way;
              if (op.kind == LOP_WR_OWN) begin
                rt_alloc.opcode = op.full ? D2H_RD_OWN_NO_DATA : D2H_RD_OWN;
              end else begin
                rt_alloc.opcode = ctrl.rd_shared ? D2H_RD_SHARED : D2H_RD_ANY;
              end
            end

          end else begin
            // Weak, strong and flush writes evict a present line first, then park on that evict. An uncached write
            // sends the evict on its claimed entry, a flush write on the victim entry. A write without a claim (lost
            // to a link abort, or an ownership write that left S0 before ALLOC_EN went to 0) only replays.
            if (hit_leaves) begin
              if (uncached_class && !claim) begin
                claim_missing = 1'b1;
                leave = LEAVE_PARK;
                leave_wait = WAIT_NONE;
              end else if (!uncached_class && !victim_entry_valid) begin
                leave = LEAVE_PARK;
                leave_wait = WAIT_WT_FREE;
              end else begin
                use_claim = uncached_class;
                ev_eviction = 1'b1;
                evict = 1'b1;
                way_write = 1'b1;
                way_index = hit_way;
                way_state = LINE_I;
                leave = LEAVE_PARK;
                leave_wait = WAIT_WT;
                leave_wait_idx = wait_idx_t'(uncached_class ? claim_idx : victim_entry_idx);
              end

            end else if (uncached_class) begin
              if (!claim) begin
                claim_missing = 1'b1;
                leave = LEAVE_PARK;
                leave_wait = WAIT_NONE;
              end else begin
                use_claim = 1'b1;
                ev_eviction = hit_clean;
                way_write = hit_clean;
                way_index = hit_way;
                way_state = LINE_I;
                wt_alloc_valid = 1'b1;
                if (strong_class) begin
                  wt_alloc.opcode = op.full ? D2H_ITOM_WR : D2H_WR_INV;
                end else begin
                  wt_alloc.opcode = op.full ? D2H_WO_WR_INV_F : D2H_WO_WR_INV;
                end
                wt_alloc.line = op.line;
                wt_alloc.has_data = 1'b1;
                wt_alloc.complete = 1'b1;
                wt_alloc.weak_write = (op.kind == LOP_WR_WEAK);
                wt_alloc.port = op.port;
                wt_alloc.burst = op.burst;
                dop_valid = 1'b1;
                dop.kind = DOP_COPY_WRITE;
                dop.wr_trk = claim_idx;
              end

            end else if (!clf_gnt) begin
              leave = LEAVE_PARK;
              leave_wait = WAIT_CLF_FREE;

            end else begin
              // CLFlush. A clean copy under the silent policy is dropped here, and the write completes at its GO-I.
              ev_eviction = hit_clean;
              way_write = hit_clean;
              way_index = hit_way;
              way_state = LINE_I;
              clf_alloc_valid = 1'b1;
            end
          end

          rt_alloc.line = op.line;
          rt_alloc.kind = op.kind;
          rt_alloc.full = op.full;
          rt_alloc.port = op.port;
          rt_alloc.rob_slot = op.rob_slot;
          rt_alloc.wbuf_idx = op.wbuf_idx;
          rt_alloc.burst = op.burst;
        end

        // INSTALLS
        // An aborted install frees its way and answers with an error. The fill buffer is not read,
        // so a read returns zero data and an ownership write only releases its port line. An
        // install that reaches S3 after link-down is aborted the same way.
        SRC_INSTALL: begin
          way_write = !op.no_allocate && !op.timeout;
          way_index = op.way;
          way_state = LINE_I;
          if (!op.no_allocate && !install_abort) begin
            unique case (op.go_state)
              GO_M: way_state = LINE_M;
              GO_E: way_state = (op.kind == LOP_WR_OWN) ? LINE_M : LINE_E;
              GO_S: way_state = LINE_S;
              default: way_state = LINE_I;
            endcase
          end
          dop.way = op.way;
          dop.rd_trk = op.rd_trk;
          if (op.timeout) begin
            // Timed out: answer the AXI op now. The tracker, its way and the port write data stay for the late GO.
            dop_valid = (op.kind == LOP_READ);
            dop.kind  = DOP_ERROR_PORT;
          end else if (install_abort) begin
            dop_valid = (op.kind == LOP_WR_OWN) || !op.orphan;
            dop.kind  = (op.kind == LOP_WR_OWN) ? DOP_RELEASE : DOP_ERROR_PORT;
          end else begin
            dop_valid = 1'b1;
            dop.kind = DOP_INSTALL;
            dop.poison = op.poison;
            dop.write_array = (way_state != LINE_I);
            dop.forward = (op.kind == LOP_READ) && !op.orphan;
            dop.merge = (op.kind == LOP_WR_OWN);
            dop.error = (op.go_state == GO_ERR);
          end
          cmpl_valid = (op.kind == LOP_WR_OWN) && (!op.orphan || op.timeout);
          cmpl.error = ((op.go_state != GO_M) && (op.go_state != GO_E)) || install_abort || op.timeout;
          cmpl.weak_write = 1'b0;
          rt_retire_valid = !op.timeout;
        end

        // SNOOPS
        // Snoops still in the bank at link-down are dropped without an answer or a state change.
        SRC_SNOOP: begin
          leave = LEAVE_DONE;
          snoop_valid = snoop_answer;
          snoop_result.rsp = snoop_rsp;
          snoop_result.source = snoop_source;
          wt_snoop_valid = snoop_wt;
          wt_snoop_cancel = snoop_wt_cancel;
          wt_snoop_take_data = snoop_wt_take_data;
          way_write = snoop_way_write;
          way_index = hit_way;
          way_state = snoop_way_state;
          if (snoop_park) begin
            leave = LEAVE_PARK;
            leave_wait = WAIT_RT;
            leave_wait_idx = wait_idx_t'(rt_idx);
          end
          if (snoop_array_data) begin
            dop_valid = 1'b1;
            dop.kind = DOP_SNOOP;
            dop.way = hit_way;
          end
        end

        // MAINTENANCE
        SRC_MAINT: begin
          clear_set = (op.mop == MOP_INVALIDATE);
          flush_result = (op.mop == MOP_FLUSH);

          // One line per op. A line that must leave with a message and finds no write tracker
          // is left for the next pass.
          if (op.mop == MOP_FLUSH && link_active && flush_valid) begin
            if (evict_leaves && !victim_entry_valid) begin
              flush_again = 1'b1;
            end else begin
              flush_again = flush_more;
              ev_eviction = 1'b1;
              evict       = 1'b1;
              way_write   = 1'b1;
              way_index   = evict_way;
              way_state   = LINE_I;
            end
          end
        end

        default: ;
      endcase

      // EVICTION MESSAGE AND DATA
      if (evict && evict_leaves) begin
        wt_alloc_valid = 1'b1;
        wt_alloc.opcode = (evict_state == LINE_M) ? D2H_DIRTY_EVICT :
            ((policy == CLEAN_EVICT) ? D2H_CLEAN_EVICT : D2H_CLEAN_EVICT_NO_DATA);
        wt_alloc.line = evict_line;
        wt_alloc.victim = 1'b1;
        wt_alloc.has_data = evict_has_data;
      end
      if (evict && evict_has_data) begin
        dop_valid = 1'b1;
        dop.kind = DOP_VICTIM;
        dop.line = evict_line;
        dop.way = evict_way;
        dop.wr_trk = use_claim ? claim_idx : victim_entry_idx;
      end
    end
  end

  // WRITE ENTRY USE
  // An entry claimed in S0 and not allocated goes back, and so does its weak slot. A slot is used only by the weak
  // write's own tracker, never by an evict sent on its entry.
  assign wt_alloc_idx = use_claim ? claim_idx : victim_entry_idx;
  assign victim_take = wt_alloc_valid && !use_claim;
  assign return_valid = valid && claim && !(wt_alloc_valid && use_claim);
  assign slot_return = valid && claim_weak && !(wt_alloc_valid && wt_alloc.weak_write);

  // LOOKUP EVENTS
  // Counted at the first S3 of an AXI op by the state found then, so a parked op that hits later
  // stays counted as a miss.
  assign ev_lookup = valid && (op.src == SRC_PORT) && !op.replay;
  assign ev_hit = ev_lookup && hit;
  assign ev_miss = ev_lookup && !hit;

  // STATE WORD WRITE
  always_comb begin
    state_mask = '0;
    state_data = '0;
    if (way_write) begin
      state_mask[way_index*StateW+:StateW] = '1;
      state_data[way_index*StateW+:StateW] = way_state;
    end
    if (plru_write) begin
      state_mask[PlruLsb+:PlruW] = plru_touch_mask(plru_way);
      state_data[PlruLsb+:PlruW] = plru_touch_bits(plru_way);
    end
    if (clear_set) begin
      state_mask = '1;
      state_data = '0;
      for (int w = 0; w < NumWays; w++) begin
        if (keep_ways[w]) state_mask[w*StateW+:StateW] = '0;
      end
    end
  end

  assign state_write = valid && (way_write || plru_write || clear_set);

endmodule
