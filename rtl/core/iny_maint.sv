// APB registers, recovery sweep and link status, whole-cache flush, CLFlush trackers, error log and counters.
module iny_maint
  import iny_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
           iny_csr_if.maint                      csr,
           iny_maint_if.maint                    maint,
           iny_h2d_maint_if.maint                h2d_maint,
           iny_d2h_if.maint                      d2h,
           iny_cmpl_if.source                    cmpl,
           iny_event_if.maint                    events,
    input  logic                  [NumRdTrk-1:0] rd_orphaned,
    input  logic                  [NumWrTrk-1:0] wr_orphaned,
    input  logic                                 link_up,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  [        11:0] apb_paddr,    // registers are word aligned, bits [1:0] are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [        31:0] apb_pwdata,
    input  logic                  [         3:0] apb_pstrb,
    output logic                  [        31:0] apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic                                 irq
);

  // REGISTER OFFSETS
  localparam logic [11:0] RegCtrl = 12'h000;
  localparam logic [11:0] RegSnoopDataBound = 12'h004;
  localparam logic [11:0] RegTimeoutTick = 12'h008;
  localparam logic [11:0] RegWeakWriteCap = 12'h00C;
  localparam logic [11:0] RegOrderedId0 = 12'h010;
  localparam logic [11:0] RegFlushCtrl = 12'h020;
  localparam logic [11:0] RegFlushStatus = 12'h024;
  localparam logic [11:0] RegPerfCtrl = 12'h028;
  localparam logic [11:0] RegStatus = 12'h030;
  localparam logic [11:0] RegOrphanCount = 12'h034;
  localparam logic [11:0] RegErrFirstClass = 12'h040;
  localparam logic [11:0] RegErrFirstAddrLo = 12'h044;
  localparam logic [11:0] RegErrFirstAddrHi = 12'h048;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [11:0] RegIrqEnable = 12'h054;
  localparam logic [11:0] RegEccInjectCtrl = 12'h060;
  localparam logic [11:0] RegEccInjectBits = 12'h064;
  localparam logic [11:0] RegEccInjectLoc = 12'h068;
  localparam logic [11:0] RegErrCount0 = 12'h080;
  localparam logic [11:0] RegPerfLookups = 12'h0C0;
  localparam logic [11:0] RegPerfSnoops = 12'h0CC;
  localparam logic [11:0] RegPerfPulls = 12'h0D4;

  localparam int unsigned NumPerf = 6;
  localparam int unsigned PerfLookups = 0;
  localparam int unsigned PerfHits = 1;
  localparam int unsigned PerfMisses = 2;
  localparam int unsigned PerfSnoops = 3;
  localparam int unsigned PerfEvictions = 4;
  localparam int unsigned PerfPulls = 5;
  localparam int unsigned SweepW = SetW + 1;
  localparam int unsigned TickW = 24;
  localparam int unsigned NumOrphanBits = NumRdTrk + NumWrTrk + NumClfTrk + 1;
  localparam int unsigned OrphanChunk = 32;
  localparam int unsigned NumOrphanChunks = (NumOrphanBits + OrphanChunk - 1) / OrphanChunk;
  localparam int unsigned OrphanPartW = $clog2(OrphanChunk + 1);
  localparam int unsigned OrphanCountW = 9;

  typedef enum logic [1:0] {
    RECOVER_SWEEP,
    RECOVER_WAIT_LINK,
    RECOVER_ACTIVE
  } recover_state_e;

  // APB ACCESS
  logic access;
  logic setup;
  logic sample;  // read data is loaded at the end of this cycle
  logic sampled_q;  // the access phase has its read data
  logic write_access;
  logic [11:0] word_addr;
  logic [31:0] byte_mask;

  // An access phase whose setup phase fell in reset has no read data yet, so it takes one wait
  // state and samples then. Every other access phase completes at once.
  assign setup = apb_psel && !apb_penable;
  assign sample = setup || (apb_psel && apb_penable && !sampled_q);
  assign access = apb_psel && apb_penable && rst_n && sampled_q;
  assign write_access = access && apb_pwrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_q <= 1'b0;
    end else begin
      sampled_q <= sample;
    end
  end

  assign word_addr = {apb_paddr[11:2], 2'b00};
  assign apb_pready = access;
  assign apb_pslverr = 1'b0;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  function automatic logic [31:0] merge_write(logic [31:0] old_value);
    return (old_value & ~byte_mask) | (apb_pwdata & byte_mask);
  endfunction

  // CONTROL REGISTERS
  logic alloc_enable;
  logic rd_shared;
  logic [1:0] clean_victim;
  logic [7:0] snoop_data_bound;
  logic [23:0] timeout_tick;
  logic [6:0] weak_write_cap;
  logic [NumPorts-1:0][15:0] ordered_id;
  logic [NumErrClasses-1:0] irq_enable;
  logic ecc_arm;
  logic ecc_two_bits;
  logic ecc_match_location;
  logic [StoredBitW-1:0] ecc_bit_a;
  logic [StoredBitW-1:0] ecc_bit_b;
  set_t ecc_set;
  way_t ecc_way;
  bank_t ecc_bank;
  logic [31:0] ecc_ctrl_value;
  logic [31:0] ecc_bits_value;
  logic [31:0] ecc_loc_value;

  assign ecc_ctrl_value = {29'd0, ecc_match_location, ecc_two_bits, ecc_arm};
  assign ecc_bits_value = {6'd0, 10'(ecc_bit_b), 6'd0, 10'(ecc_bit_a)};
  assign ecc_loc_value  = {6'd0, 2'(ecc_bank), 4'd0, 4'(ecc_way), 8'd0, 8'(ecc_set)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_enable <= 1'b1;
      rd_shared <= 1'b0;
      clean_victim <= 2'd0;
      snoop_data_bound <= 8'd4;
      timeout_tick <= '0;
      weak_write_cap <= 7'd32;
      ordered_id <= '0;
      irq_enable <= '0;
      ecc_two_bits <= 1'b0;
      ecc_match_location <= 1'b0;
      ecc_bit_a <= '0;
      ecc_bit_b <= '0;
      ecc_set <= '0;
      ecc_way <= '0;
      ecc_bank <= '0;
    end else if (write_access) begin
      unique case (word_addr)
        RegCtrl:
        {clean_victim, rd_shared, alloc_enable} <= 4'(merge_write({28'd0, clean_victim, rd_shared, alloc_enable}));
        RegSnoopDataBound: snoop_data_bound <= 8'(merge_write({24'd0, snoop_data_bound}));
        RegTimeoutTick: timeout_tick <= 24'(merge_write({8'd0, timeout_tick}));
        RegWeakWriteCap: weak_write_cap <= 7'(merge_write({25'd0, weak_write_cap}));
        RegOrderedId0, RegOrderedId0 + 12'h4, RegOrderedId0 + 12'h8, RegOrderedId0 + 12'hC: begin
          ordered_id[word_addr[3:2]] <= 16'(merge_write({16'd0, ordered_id[word_addr[3:2]]}));
        end
        RegIrqEnable: irq_enable <= NumErrClasses'(merge_write(32'(irq_enable)));
        RegEccInjectCtrl: {ecc_match_location, ecc_two_bits} <= 2'(merge_write(ecc_ctrl_value) >> 1);
        RegEccInjectBits: begin
          ecc_bit_a <= StoredBitW'(merge_write(ecc_bits_value));
          ecc_bit_b <= StoredBitW'(merge_write(ecc_bits_value) >> 16);
        end
        RegEccInjectLoc: begin
          ecc_set  <= SetW'(merge_write(ecc_loc_value));
          ecc_way  <= WayW'(merge_write(ecc_loc_value) >> 16);
          ecc_bank <= BankW'(merge_write(ecc_loc_value) >> 24);
        end
        default: ;
      endcase
    end
  end

  // ECC INJECTION ARM
  // The bank that applies the injection clears ARM, and that clear wins over a write in the same
  // cycle because the write found the bit already set.
  logic ecc_arm_write;
  logic ecc_arm_next;

  assign ecc_arm_write = write_access && (word_addr == RegEccInjectCtrl) && apb_pstrb[0] && apb_pwdata[0];
  assign ecc_arm_next  = (events.ecc_injected != '0) ? 1'b0 : (ecc_arm_write || ecc_arm);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_arm <= 1'b0;
    end else begin
      ecc_arm <= ecc_arm_next;
    end
  end

  // Reserved and out-of-range settings map to the behaviour the register table gives them.
  always_comb begin
    csr.ctrl = '0;
    csr.ctrl.alloc_enable = alloc_enable;
    csr.ctrl.rd_shared = rd_shared;
    csr.ctrl.clean_policy = (clean_victim == 2'd3) ? CLEAN_SILENT : clean_policy_e'(clean_victim);
    csr.ctrl.snoop_data_bound = (snoop_data_bound == '0) ? 8'd1 : snoop_data_bound;
    csr.ctrl.timeout_tick = timeout_tick;
    if (weak_write_cap == '0) begin
      csr.ctrl.weak_write_cap = (WrTrkW + 1)'(1);
    end else if (weak_write_cap > 7'(NumWrCqid)) begin
      csr.ctrl.weak_write_cap = (WrTrkW + 1)'(NumWrCqid);
    end else begin
      csr.ctrl.weak_write_cap = (WrTrkW + 1)'(weak_write_cap);
    end
    for (int port = 0; port < NumPorts; port++) begin
      csr.ctrl.ordered_mask[port] = ordered_id[port];
    end
    csr.ctrl.ecc_inject = '{
        arm: ecc_arm,
        two_bits: ecc_two_bits,
        match_location: ecc_match_location,
        bit_a: ecc_bit_a,
        bit_b: ecc_bit_b,
        bank: ecc_bank,
        set: ecc_set,
        way: ecc_way
    };
  end

  // RECOVERY AND LINK
  recover_state_e recover_state;
  recover_state_e recover_state_next;
  logic link_up_q;  // previous sample for the edge, starts high
  logic link_edge_seen;  // rise seen during the sweep, link_up high since
  logic link_rise;
  logic link_edge_live;  // a rise that still counts this cycle
  logic link_down;
  logic [NumBanks-1:0][SweepW-1:0] sweep_set;
  logic [NumBanks-1:0] bank_swept;
  logic sweep_done;
  logic aborts_done;
  logic recover_done;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_swept[bank] = sweep_set[bank][SetW];
    end
  end
  assign sweep_done   = &bank_swept;

  assign link_rise = link_up && !link_up_q;
  assign link_edge_live = link_up && (link_edge_seen || !link_up_q);

  // Every read, write and CLFlush tracker is aborted while the link is down. The ports stay
  // closed until the last one has retired, so no new operation meets an aborted line.
  assign aborts_done  = (&maint.trackers_idle) && (maint.clf_busy == '0);
  assign recover_done = sweep_done && aborts_done;

  // The recovery sweep takes the op lanes from a flush, which then ends on the link going down.
  logic [NumBanks-1:0] flush_op_valid;
  set_t flush_op_set[NumBanks];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_sweep
    always_comb begin
      if (recover_state == RECOVER_SWEEP) begin
        maint.op_valid[bank] = !bank_swept[bank];
        maint.op[bank] = '{kind: MOP_INVALIDATE, set: sweep_set[bank][SetW-1:0]};
      end else begin
        maint.op_valid[bank] = flush_op_valid[bank];
        maint.op[bank] = '{kind: MOP_FLUSH, set: flush_op_set[bank]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recover_state <= RECOVER_SWEEP;
      // A rising edge needs link_up sampled low after reset, so a link held high through reset is not one.
      link_up_q <= 1'b1;
      link_edge_seen <= 1'b0;
      link_down <= 1'b0;
      sweep_set <= '0;
    end else begin
      link_up_q   <= link_up;
      link_down   <= (recover_state == RECOVER_ACTIVE) && !link_up;

      for (int bank = 0; bank < NumBanks; bank++) begin
        if (recover_state == RECOVER_SWEEP && maint.op_valid[bank] && maint.op_ready[bank]) begin
          sweep_set[bank] <= sweep_set[bank] + 1'b1;
        end
      end

      recover_state <= recover_state_next;

      // A rise seen during the sweep counts while link_up stays high, and a low sample drops it in every state.
      if (!link_up) begin
        link_edge_seen <= 1'b0;
      end else if (recover_state == RECOVER_SWEEP && !link_up_q) begin
        link_edge_seen <= 1'b1;
      end

      // Link-down restarts the sweep and waits for the next rising edge.
      if (recover_state == RECOVER_ACTIVE && !link_up) sweep_set <= '0;
    end
  end

  always_comb begin
    recover_state_next = recover_state;
    unique case (recover_state)
      RECOVER_SWEEP: begin
        if (recover_done) begin
          recover_state_next = link_edge_live ? RECOVER_ACTIVE : RECOVER_WAIT_LINK;
        end
      end
      RECOVER_WAIT_LINK: begin
        if (link_rise) recover_state_next = RECOVER_ACTIVE;
      end
      RECOVER_ACTIVE: begin
        if (!link_up) recover_state_next = RECOVER_SWEEP;
      end
      default: recover_state_next = RECOVER_SWEEP;
    endcase
  end

  assign csr.ports_open  = (recover_state != RECOVER_SWEEP);
  assign csr.link_active = (recover_state == RECOVER_ACTIVE);
  assign csr.link_down   = link_down;

  // TIMEOUT TICK
  logic [TickW-1:0] tick_count;
  logic tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      tick <= 1'b0;
    end else if (timeout_tick == '0) begin
      tick_count <= '0;
      tick <= 1'b0;
    end else if (tick_count == '0) begin
      tick_count <= timeout_tick - 1'b1;
      tick <= 1'b1;
    end else begin
      tick_count <= tick_count - 1'b1;
      tick <= 1'b0;
    end
  end

  // ORPHANED TRACKERS
  // Any orphan ends a running flush. The count is a two-stage popcount, so ORPHAN_COUNT trails the
  // flags by two cycles.
  logic [NumClfTrk-1:0] clf_orphaned;
  logic cache_flushed_orphaned;
  logic orphan_present;
  logic [NumOrphanChunks*OrphanChunk-1:0] orphan_bits;
  logic [OrphanPartW-1:0] orphan_part[NumOrphanChunks];
  logic [OrphanCountW-1:0] orphan_sum;
  logic [OrphanCountW-1:0] orphan_count;

  assign orphan_bits = (NumOrphanChunks * OrphanChunk)'({
    cache_flushed_orphaned, clf_orphaned, wr_orphaned, rd_orphaned
  });

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_present <= 1'b0;
    end else begin
      orphan_present <= (orphan_bits != '0);
    end
  end

  always_comb begin
    orphan_sum = '0;
    for (int chunk = 0; chunk < NumOrphanChunks; chunk++) begin
      orphan_sum = orphan_sum + OrphanCountW'(orphan_part[chunk]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan_count <= '0;
      for (int chunk = 0; chunk < NumOrphanChunks; chunk++) begin
        orphan_part[chunk] <= '0;
      end
    end else begin
      orphan_count <= orphan_sum;
      for (int chunk = 0; chunk < NumOrphanChunks; chunk++) begin
        orphan_part[chunk] <= OrphanPartW'($countones(orphan_bits[chunk*OrphanChunk+:OrphanChunk]));
      end
    end
  end

  assign maint.clf_orphaned = clf_orphaned;

  // WHOLE-CACHE FLUSH
  logic flush_start;
  logic flush_busy;
  logic [2:0] flush_status_next;
  logic flush_error_event;
  logic flush_hold;
  logic cache_flushed_start;
  logic cache_flushed_busy;
  logic cache_flushed_done;
  logic cache_flushed_expect_go;
  logic cache_flushed_timeout;
  logic [1:0] clf_err_valid;
  err_event_t clf_err[2];

  assign flush_start = write_access && word_addr == RegFlushCtrl && apb_pstrb[0] && apb_pwdata[0];

  iny_maint_flush u_flush (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_active          (csr.link_active),
      .start                (flush_start),
      .op_valid             (flush_op_valid),
      .op_set               (flush_op_set),
      .op_ready             (maint.op_ready),
      .result               (maint.flush_result),
      .again                (maint.flush_again),
      .trackers_idle        (maint.trackers_idle),
      .clf_idle             (maint.clf_busy == '0),
      .orphan_present       (orphan_present),
      .cache_flushed_start  (cache_flushed_start),
      .cache_flushed_done   (cache_flushed_done),
      .cache_flushed_timeout(cache_flushed_timeout),
      .hold                 (flush_hold),
      .busy                 (flush_busy),
      .status_next          (flush_status_next),
      .error_event          (flush_error_event)
  );

  assign csr.flush_hold = flush_hold;
  // An orphaned CacheFlushed no longer holds installs because its flush has ended.
  assign maint.cache_flushed_pending = cache_flushed_busy && !cache_flushed_orphaned;

  // CLFLUSH TRACKERS
  iny_clflush u_clflush (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_active            (csr.link_active),
      .flush_hold             (flush_hold),
      .tick                   (tick),
      .lookup_valid           (maint.lookup_valid),
      .lookup_line            (maint.lookup_line),
      .match_valid            (maint.match_valid),
      .match_idx              (maint.match_idx),
      .alloc_req              (maint.clf_req),
      .alloc_gnt              (maint.clf_free_valid),
      .alloc_idx              (maint.clf_free_idx),
      .alloc_valid            (maint.clf_alloc_valid),
      .alloc_line             (maint.clf_alloc_line),
      .alloc_port             (maint.clf_alloc_port),
      .alloc_burst            (maint.clf_alloc_burst),
      .busy                   (maint.clf_busy),
      .retiring               (maint.clf_retiring),
      .expect_go              (h2d_maint.clf_busy),
      .orphaned               (clf_orphaned),
      .tracker_line           (h2d_maint.clf_line),
      .cache_flushed_start    (cache_flushed_start),
      .cache_flushed_busy     (cache_flushed_busy),
      .cache_flushed_expect_go(cache_flushed_expect_go),
      .cache_flushed_done     (cache_flushed_done),
      .cache_flushed_orphaned (cache_flushed_orphaned),
      .cache_flushed_timeout  (cache_flushed_timeout),
      .rsp_valid              (h2d_maint.rsp_valid),
      .rsp_cache_flushed      (h2d_maint.rsp_cache_flushed),
      .rsp_idx                (h2d_maint.rsp_idx),
      .req_valid              (d2h.req_valid[ReqSrcMaint]),
      .req_ready              (d2h.req_ready[ReqSrcMaint]),
      .req                    (d2h.req[ReqSrcMaint]),
      .cmpl_valid             (cmpl.valid[CmplSrcMaint]),
      .cmpl                   (cmpl.cmpl[CmplSrcMaint]),
      .err_valid              (clf_err_valid),
      .err                    (clf_err)
  );

  assign h2d_maint.cache_flushed_busy = cache_flushed_expect_go;
  assign h2d_maint.clf_allocated      = maint.clf_busy;

  // Only a GO-I reaches the maintenance lanes, because the H2D input drops every other answer.
  /* verilator lint_off UNUSEDSIGNAL */
  go_state_e unused_go_state[2];
  assign unused_go_state = h2d_maint.rsp_go_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // ERROR LOG
  logic first_valid_next;
  logic first_is_uqid_next;
  logic first_unknown_next;
  err_event_t first_error_next;
  logic [NumErrClasses-1:0][31:0] err_count_next;
  logic [NumErrClasses-1:0] irq_status_next;
  logic err_first_clear;
  logic [NumErrClasses-1:0] err_count_clear;
  logic irq_status_write;

  // ERROR EVENT STAGE
  // Events of the other units reach the log a cycle late, while the flush, CLFlush and sweep
  // events of this unit go in directly. LINE_UNKNOWN qualifies the H2D input's event, so it takes
  // the same stage.
  logic [NumBanks-1:0] ecc_corrected_q;
  logic [NumErrSrc-1:0] err_valid_q;
  err_event_t err_q[NumErrSrc];
  logic err_line_unknown_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected_q <= '0;
      err_valid_q <= '0;
      err_line_unknown_q <= 1'b0;
    end else begin
      ecc_corrected_q <= events.ecc_corrected;
      err_valid_q <= events.err_valid;
      err_line_unknown_q <= h2d_maint.err_line_unknown;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < NumErrSrc; source++) begin
      err_q[source] <= events.err[source];
    end
  end

  // Register writes
  assign err_first_clear  = write_access && word_addr == RegErrFirstClass && apb_pstrb[3] && apb_pwdata[31];
  assign irq_status_write = write_access && word_addr == RegIrqStatus;

  always_comb begin
    for (int class_index = 0; class_index < NumErrClasses; class_index++) begin
      err_count_clear[class_index] = write_access && (apb_pstrb != '0) &&
          (word_addr == RegErrCount0 + 12'(4 * class_index));
    end
  end

  iny_maint_log u_log (
      .clk               (clk),
      .rst_n             (rst_n),
      .ecc_corrected     (ecc_corrected_q),
      .err_valid         (err_valid_q),
      .err               (err_q),
      .err_line_unknown  (err_line_unknown_q),
      .flush_error       (flush_error_event),
      .clf_err_valid     (clf_err_valid),
      .clf_err           (clf_err),
      .sweep_lost        (maint.sweep_lost),
      .sweep_lost_line   (maint.sweep_lost_line),
      .first_clear       (err_first_clear),
      .count_clear       (err_count_clear),
      .irq_clear         (irq_status_write),
      .irq_clear_mask    (NumErrClasses'(apb_pwdata & byte_mask)),
      .irq_enable        (irq_enable),
      .first_valid_next  (first_valid_next),
      .first_is_uqid_next(first_is_uqid_next),
      .first_unknown_next(first_unknown_next),
      .first_error_next  (first_error_next),
      .err_count_next    (err_count_next),
      .irq_status_next   (irq_status_next),
      .irq               (irq)
  );

  // PERFORMANCE COUNTERS
  logic [NumPerf-1:0][31:0] perf_count;
  logic [NumPerf-1:0][2:0] perf_step;
  logic [NumPerf-1:0][31:0] perf_base;  // without the snoop and pull pulses of this cycle
  logic [NumPerf-1:0][31:0] perf_count_next;
  logic [31:0] snoop_plus;
  logic [31:0] pull_plus;
  logic perf_clear;
  logic [NumBanks-1:0] lookup_q;
  logic [NumBanks-1:0] hit_q;
  logic [NumBanks-1:0] miss_q;
  logic [NumBanks-1:0] eviction_q;

  // Bank pulse stage
  // Pulses of the cycle in which CLEAR applies are dropped here, so the counters restart with the
  // same pulse as they would without the stage. The four bank counts share the stage, which keeps
  // HITS plus MISSES equal to LOOKUPS at every read.
  always_ff @(posedge clk) begin
    if (!rst_n || perf_clear) begin
      lookup_q <= '0;
      hit_q <= '0;
      miss_q <= '0;
      eviction_q <= '0;
    end else begin
      lookup_q <= events.lookup;
      hit_q <= events.hit;
      miss_q <= events.miss;
      eviction_q <= events.eviction;
    end
  end

  assign perf_step[PerfLookups] = 3'($countones(lookup_q));
  assign perf_step[PerfHits] = 3'($countones(hit_q));
  assign perf_step[PerfMisses] = 3'($countones(miss_q));
  assign perf_step[PerfSnoops] = '0;
  assign perf_step[PerfEvictions] = 3'($countones(eviction_q));
  assign perf_step[PerfPulls] = '0;

  always_comb begin
    for (int counter = 0; counter < NumPerf; counter++) begin
      perf_base[counter] = perf_clear ? '0 : perf_count[counter] + 32'(perf_step[counter]);
    end
  end

  // Snoop and pull pulses
  // Both pulses come from block inputs late in the cycle and count in the cycle they occur. The
  // incremented values are formed from registers ahead of them, so each pulse only selects
  // between two prepared values, here and in the read data.
  assign snoop_plus = perf_clear ? '0 : perf_count[PerfSnoops] + 32'd1;
  assign pull_plus  = perf_clear ? '0 : perf_count[PerfPulls] + 32'd1;

  always_comb begin
    perf_count_next = perf_base;
    if (events.snoop) perf_count_next[PerfSnoops] = snoop_plus;
    if (events.pull) perf_count_next[PerfPulls] = pull_plus;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_clear <= 1'b0;
      perf_count <= '0;
    end else begin
      perf_clear <= write_access && word_addr == RegPerfCtrl && apb_pstrb[0] && apb_pwdata[0];
      perf_count <= perf_count_next;
    end
  end

  // READ DATA
  // Decoded in the setup phase and held in a flop through the access phase, so no path runs from
  // apb_paddr to apb_prdata. The value is taken from what the registers hold after the setup edge,
  // so a read returns the state of its access phase.
  logic [31:0] read_value;
  logic [31:0] read_plus;
  logic read_snoops;
  logic read_pulls;
  logic read_bump;  // a late pulse counts in the register read
  logic [31:0] read_data_q;

  always_comb begin
    read_value = '0;
    unique case (word_addr)
      RegCtrl: read_value = {28'd0, clean_victim, rd_shared, alloc_enable};
      RegSnoopDataBound: read_value = {24'd0, snoop_data_bound};
      RegTimeoutTick: read_value = {8'd0, timeout_tick};
      RegWeakWriteCap: read_value = {25'd0, weak_write_cap};
      RegOrderedId0, RegOrderedId0 + 12'h4, RegOrderedId0 + 12'h8, RegOrderedId0 + 12'hC: begin
        read_value = {16'd0, ordered_id[word_addr[3:2]]};
      end
      RegFlushStatus: read_value = {29'd0, flush_status_next};
      RegStatus: begin
        read_value = {
          29'd0, link_up, recover_state_next == RECOVER_ACTIVE, recover_state_next == RECOVER_SWEEP
        };
      end
      RegOrphanCount: read_value = 32'(orphan_sum);
      RegErrFirstClass: begin
        read_value = {
          first_valid_next,
          3'd0,
          first_error_next.tag,
          6'd0,
          first_unknown_next,
          first_is_uqid_next,
          4'd0,
          4'(first_error_next.err_class)
        };
      end
      RegErrFirstAddrLo: read_value = {first_error_next.line[25:0], 6'd0};
      RegErrFirstAddrHi: read_value = {12'd0, first_error_next.line[LineAddrW-1:26]};
      RegIrqStatus: read_value = 32'(irq_status_next);
      RegIrqEnable: read_value = 32'(irq_enable);
      RegEccInjectCtrl: read_value = {ecc_ctrl_value[31:1], ecc_arm_next};
      RegEccInjectBits: read_value = ecc_bits_value;
      RegEccInjectLoc: read_value = ecc_loc_value;
      default: begin
        if (word_addr >= RegErrCount0 && word_addr < RegErrCount0 + 12'(4 * NumErrClasses)) begin
          read_value = err_count_next[word_addr[5:2]];
        end else if (word_addr >= RegPerfLookups && word_addr < RegPerfLookups + 12'(4 * NumPerf)) begin
          read_value = perf_base[word_addr[4:2]];
        end
      end
    endcase
  end

  // Late counts
  assign read_snoops = (word_addr == RegPerfSnoops);
  assign read_pulls  = (word_addr == RegPerfPulls);
  assign read_plus   = read_snoops ? snoop_plus : pull_plus;
  assign read_bump   = (read_snoops && events.snoop) || (read_pulls && events.pull);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (sample && !apb_pwrite) begin
      read_data_q <= read_bump ? read_plus : read_value;
    end
  end

  assign apb_prdata = read_data_q;

endmodule
