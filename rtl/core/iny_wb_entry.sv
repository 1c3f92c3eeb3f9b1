// Write-tracker entries: per-tracker state, host answers, snoop actions and ages.
module iny_wb_entry
  import iny_pkg::*;
#(
    parameter int unsigned TickW = 24
) (
    input logic             clk,
    input logic             rst_n,
    input logic             abort,        // registered link abort
    input logic [TickW-1:0] timeout_tick,

    // allocation from the banks, each entry from the bank that holds it
    input logic      [NumWrTrk-1:0] alloc_hit,
    input bank_t                    owner    [NumWrTrk],
    input wr_alloc_t                alloc    [NumBanks],

    // fields read for the offered request and the retire lanes, registered
    input  logic              req_rd_valid,
    input  wr_trk_t           req_rd_idx,
    output d2h_req_op_e       req_opcode,
    input  logic        [1:0] lane_rd_valid,
    input  wr_trk_t           lane_rd_idx  [2],
    output port_t             lane_port    [2],
    output burst_t            lane_burst   [2],

    // snoop actions
    input logic    [NumBanks-1:0] snoop_valid,
    input wr_trk_t                snoop_idx      [NumBanks],
    input logic    [NumBanks-1:0] snoop_cancel,
    input logic    [NumBanks-1:0] snoop_take_data,
    input uqid_t                  snoop_uqid     [NumBanks],

    // host answers
    input logic        [1:0] rsp_valid,
    input wr_trk_t           rsp_idx     [2],
    input h2d_rsp_op_e       rsp_opcode  [2],
    input go_state_e         rsp_go_state[2],
    input uqid_t             rsp_uqid    [2],

    // buffer writes from the data banks
    input logic    buf_wr_valid,
    input wr_trk_t buf_wr_idx,

    // tracker state
    output logic [NumWrTrk-1:0] busy,
    output logic [NumWrTrk-1:0] req_issued,
    output logic [NumWrTrk-1:0] pull_committed,
    output logic [NumWrTrk-1:0] data_left,
    output logic [NumWrTrk-1:0] is_evict,
    output logic [NumWrTrk-1:0] is_dirty,
    output logic [NumWrTrk-1:0] complete,
    output logic [NumWrTrk-1:0] weak_write,
    output logic [NumWrTrk-1:0] error,
    output logic [NumWrTrk-1:0] cancelled,
    output logic [NumWrTrk-1:0] orphaned,

    // request issue and data reads
    output logic  [NumWrTrk-1:0] issue_ready,
    output logic  [NumWrTrk-1:0] fwd_ready,
    output logic  [NumWrTrk-1:0] pull_ready,
    output uqid_t                pull_uqid  [NumWrTrk],
    output uqid_t                fwd_uqid   [NumWrTrk],
    input  logic  [NumWrTrk-1:0] issue_take,
    input  logic  [NumWrTrk-1:0] fwd_take,
    input  logic  [NumWrTrk-1:0] pull_take,

    // retirement, timeouts and answers to log
    output logic       [NumWrTrk-1:0] done,
    output logic       [NumWrTrk-1:0] dirty_lost,
    output logic       [NumWrTrk-1:0] timeout_ready,
    input  logic       [NumWrTrk-1:0] retire,
    input  logic       [NumWrTrk-1:0] orphan_take,
    output logic       [         1:0] answer_log,
    output err_class_e                answer_class [2],

    output logic [NumPorts-1:0] weak_orphaned
);

  localparam int unsigned AgeW = 3;

  typedef logic [NumWrTrk-1:0] trk_vec_t;

  // What one host answer does to its tracker.
  typedef struct packed {
    logic       take_pull;
    logic       set_go;
    logic       clear_ext;
    logic       set_error;
    logic       log;
    err_class_e log_class;
  } answer_t;

  typedef struct packed {
    logic go_seen;
    logic pull_seen;
    logic need_ext;
  } phase_t;

  function automatic logic is_weak_op(d2h_req_op_e opcode);
    return (opcode == D2H_WO_WR_INV) || (opcode == D2H_WO_WR_INV_F);
  endfunction

  function automatic logic is_evict_op(d2h_req_op_e opcode);
    return evict_opcode(opcode);
  endfunction

  function automatic answer_t decode_answer(d2h_req_op_e opcode, phase_t phase, h2d_rsp_op_e msg,
                                            go_state_e go_state);
    answer_t answer;
    logic    weak_op;
    logic    pull_go;
    answer = '0;
    answer.log_class = ERR_PROTOCOL;
    weak_op = is_weak_op(opcode);
    pull_go          = (opcode == D2H_DIRTY_EVICT) || (opcode == D2H_CLEAN_EVICT) || (opcode == D2H_ITOM_WR) ||
        ((opcode == D2H_WR_INV) && !phase.pull_seen);
    case (msg)
      H2D_GO_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && pull_go;
        answer.set_go    = answer.take_pull;
      end
      H2D_GO_ERR_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && ((pull_go && (opcode != D2H_CLEAN_EVICT)) || weak_op);
        answer.set_go    = answer.take_pull;
        answer.clear_ext = answer.take_pull;
        answer.set_error = answer.take_pull;
        answer.log_class = answer.take_pull ? ERR_GO_ERR_WRITE_PULL : ERR_PROTOCOL;
      end
      H2D_GO_WRITE_PULL_DROP: begin
        // Only a CleanEvict may be dropped. On any other request the Drop is logged and the
        // tracker stays as it was, to complete on a later answer or time out.
        if (opcode == D2H_CLEAN_EVICT) begin
          answer.set_go = !phase.go_seen;
        end else begin
          answer.log_class = ERR_ILLEGAL_DROP;
        end
      end
      H2D_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && !phase.pull_seen && (opcode == D2H_WR_INV);
      end
      H2D_GO: begin
        if (!phase.go_seen && (opcode == D2H_CLEAN_EVICT_NO_DATA) && (go_state == GO_I)) begin
          answer.set_go = 1'b1;
        end
        if (!phase.go_seen && (opcode == D2H_WR_INV) && phase.pull_seen) begin
          answer.set_go    = (go_state == GO_I) || (go_state == GO_ERR);
          answer.set_error = (go_state == GO_ERR);
          answer.log_class = (go_state == GO_ERR) ? ERR_GO_ERR : ERR_PROTOCOL;
        end
      end
      H2D_FAST_GO_WRITE_PULL: begin
        answer.take_pull = !phase.go_seen && weak_op;
        answer.set_go    = answer.take_pull;
      end
      H2D_EXT_CMP: begin
        answer.clear_ext = weak_op && phase.need_ext;
      end
      default: ;
    endcase
    answer.log = answer.set_error || !(answer.take_pull || answer.set_go || answer.clear_ext);
    return answer;
  endfunction

  // TRACKER STATE
  trk_vec_t    has_data;
  trk_vec_t    expects_data;
  trk_vec_t    go_seen;
  trk_vec_t    pull_seen;
  trk_vec_t    need_ext;
  trk_vec_t    pull_pending;
  trk_vec_t    fwd_pending;
  trk_vec_t    timed_out;
  d2h_req_op_e opcode       [NumWrTrk];
  port_t       cmpl_port    [NumWrTrk];
  burst_t      burst        [NumWrTrk];

  // HOST ANSWERS
  // Lane 1 sees the effect of lane 0 when both name one tracker, because the lanes are taken in order.
  phase_t      phase0;
  phase_t      phase1;
  answer_t     answer0;
  answer_t     answer1;
  logic        same_trk;

  assign phase0   = '{go_seen[rsp_idx[0]], pull_seen[rsp_idx[0]], need_ext[rsp_idx[0]]};
  assign answer0  = decode_answer(opcode[rsp_idx[0]], phase0, rsp_opcode[0], rsp_go_state[0]);
  assign same_trk = rsp_valid[0] && (rsp_idx[0] == rsp_idx[1]);

  always_comb begin
    phase1 = '{go_seen[rsp_idx[1]], pull_seen[rsp_idx[1]], need_ext[rsp_idx[1]]};
    if (same_trk) begin
      phase1.go_seen   = phase1.go_seen | answer0.set_go;
      phase1.pull_seen = phase1.pull_seen | answer0.take_pull;
      phase1.need_ext  = phase1.need_ext & !answer0.clear_ext;
    end
  end
  assign answer1 = decode_answer(opcode[rsp_idx[1]], phase1, rsp_opcode[1], rsp_go_state[1]);

  logic    [1:0] rsp_apply;
  answer_t       answer    [2];

  assign rsp_apply[0] = rsp_valid[0] && busy[rsp_idx[0]] && req_issued[rsp_idx[0]] && !abort;
  assign rsp_apply[1] = rsp_valid[1] && busy[rsp_idx[1]] && req_issued[rsp_idx[1]] && !abort;
  assign answer[0] = answer0;
  assign answer[1] = answer1;

  // TRACKER UPDATE
  trk_vec_t busy_next;
  trk_vec_t has_data_next;
  trk_vec_t go_seen_next;
  trk_vec_t pull_seen_next;
  trk_vec_t need_ext_next;
  trk_vec_t error_next;
  trk_vec_t pull_pending_next;
  trk_vec_t fwd_pending_next;
  trk_vec_t cancelled_next;
  trk_vec_t data_left_next;
  trk_vec_t req_issued_next;
  trk_vec_t pull_committed_next;
  trk_vec_t orphaned_next;
  trk_vec_t timed_out_next;
  trk_vec_t age_full;
  trk_vec_t waiting;
  logic     tick;

  always_comb begin
    busy_next           = busy & ~retire;
    orphaned_next       = (orphaned | orphan_take) & ~retire;
    timed_out_next      = (timed_out | (tick ? (waiting & age_full) : '0)) & ~orphan_take & ~retire;
    has_data_next       = has_data;
    go_seen_next        = go_seen;
    pull_seen_next      = pull_seen;
    need_ext_next       = need_ext;
    error_next          = error;
    pull_pending_next   = pull_pending & ~pull_take;
    fwd_pending_next    = fwd_pending & ~fwd_take;
    cancelled_next      = cancelled;
    data_left_next      = data_left;
    req_issued_next     = req_issued | issue_take;
    pull_committed_next = pull_committed | pull_take;

    if (buf_wr_valid) has_data_next[buf_wr_idx] = 1'b1;

    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_apply[lane]) begin
        if (answer[lane].take_pull) begin
          pull_pending_next[rsp_idx[lane]] = 1'b1;
          pull_seen_next[rsp_idx[lane]]    = 1'b1;
        end
        if (answer[lane].set_go) go_seen_next[rsp_idx[lane]] = 1'b1;
        if (answer[lane].clear_ext) need_ext_next[rsp_idx[lane]] = 1'b0;
        if (answer[lane].set_error) error_next[rsp_idx[lane]] = 1'b1;
      end
    end

    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_valid[b] && snoop_cancel[b]) cancelled_next[snoop_idx[b]] = 1'b1;
      if (snoop_valid[b] && snoop_take_data[b]) begin
        fwd_pending_next[snoop_idx[b]] = 1'b1;
        data_left_next[snoop_idx[b]]   = 1'b1;
      end
    end

    if (abort) begin
      pull_pending_next = '0;
      fwd_pending_next  = '0;
      timed_out_next    = '0;
    end

    for (int i = 0; i < NumWrTrk; i++) begin
      if (alloc_hit[i]) begin
        busy_next[i]           = 1'b1;
        go_seen_next[i]        = 1'b0;
        pull_seen_next[i]      = 1'b0;
        need_ext_next[i]       = is_weak_op(alloc[owner[i]].opcode);
        error_next[i]          = 1'b0;
        pull_pending_next[i]   = 1'b0;
        fwd_pending_next[i]    = 1'b0;
        cancelled_next[i]      = 1'b0;
        data_left_next[i]      = 1'b0;
        req_issued_next[i]     = 1'b0;
        pull_committed_next[i] = 1'b0;
        timed_out_next[i]      = 1'b0;
        has_data_next[i]       = buf_wr_valid && (buf_wr_idx == wr_trk_t'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy           <= '0;
      has_data       <= '0;
      expects_data   <= '0;
      req_issued     <= '0;
      pull_committed <= '0;
      data_left      <= '0;
      is_evict       <= '0;
      is_dirty       <= '0;
      complete       <= '0;
      weak_write     <= '0;
      go_seen        <= '0;
      pull_seen      <= '0;
      need_ext       <= '0;
      error          <= '0;
      pull_pending   <= '0;
      fwd_pending    <= '0;
      cancelled      <= '0;
      orphaned       <= '0;
      timed_out      <= '0;
    end else begin
      busy           <= busy_next;
      has_data       <= has_data_next;
      req_issued     <= req_issued_next;
      pull_committed <= pull_committed_next;
      data_left      <= data_left_next;
      go_seen        <= go_seen_next;
      pull_seen      <= pull_seen_next;
      need_ext       <= need_ext_next;
      error          <= error_next;
      pull_pending   <= pull_pending_next;
      fwd_pending    <= fwd_pending_next;
      cancelled      <= cancelled_next;
      orphaned       <= orphaned_next;
      timed_out      <= timed_out_next;
      for (int i = 0; i < NumWrTrk; i++) begin
        if (alloc_hit[i]) begin
          expects_data[i] <= alloc[owner[i]].has_data;
          is_evict[i]     <= is_evict_op(alloc[owner[i]].opcode);
          is_dirty[i]     <= (alloc[owner[i]].opcode == D2H_DIRTY_EVICT);
          complete[i]     <= alloc[owner[i]].complete;
          weak_write[i]   <= alloc[owner[i]].weak_write;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (alloc_hit[i]) begin
        opcode[i]    <= alloc[owner[i]].opcode;
        cmpl_port[i] <= alloc[owner[i]].port;
        burst[i]     <= alloc[owner[i]].burst;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_apply[lane] && answer[lane].take_pull) pull_uqid[rsp_idx[lane]] <= rsp_uqid[lane];
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (snoop_valid[b] && snoop_take_data[b]) fwd_uqid[snoop_idx[b]] <= snoop_uqid[b];
    end
  end

  // FIELD READS
  always_ff @(posedge clk) begin
    if (req_rd_valid) req_opcode <= opcode[req_rd_idx];
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_rd_valid[lane]) begin
        lane_port[lane]  <= cmpl_port[lane_rd_idx[lane]];
        lane_burst[lane] <= burst[lane_rd_idx[lane]];
      end
    end
  end

  // TIMEOUTS
  // Ages count ticks from allocation and stop at 7. A tracker still waiting for a host message at the
  // next tick has reached 8 and times out.
  logic     [TickW-1:0] tick_count;
  logic     [ AgeW-1:0] age        [NumWrTrk];
  trk_vec_t             port_weak  [NumPorts];

  assign waiting = busy & ~orphaned & ~cancelled & (~go_seen | need_ext);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else if (timeout_tick == '0) begin
      tick_count <= '0;
      tick       <= 1'b0;
    end else if (tick_count == '0) begin
      tick_count <= timeout_tick - 1'b1;
      tick       <= 1'b1;
    end else begin
      tick_count <= tick_count - 1'b1;
      tick       <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumWrTrk; i++) begin
        age[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumWrTrk; i++) begin
        if (alloc_hit[i]) begin
          age[i] <= '0;
        end else if (tick && busy[i] && !age_full[i]) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumWrTrk; i++) begin
      age_full[i] = (age[i] == '1);
    end
  end

  // ORPHANED WEAK WRITES PER PORT
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int i = 0; i < NumWrTrk; i++) begin
        port_weak[p][i] = weak_write[i] && (cmpl_port[i] == port_t'(p));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_orphaned <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        weak_orphaned[p] <= ((orphaned & port_weak[p]) != '0);
      end
    end
  end

  // REQUEST ISSUE AND DATA READS
  assign issue_ready = busy & ~req_issued & ~cancelled & (has_data | ~expects_data);
  assign fwd_ready = fwd_pending & has_data;
  assign pull_ready = pull_pending;

  // RETIREMENT AND ANSWERS TO LOG
  assign dirty_lost = is_dirty & ~data_left & ~pull_committed;
  assign done = busy & (abort ? '1 : (~fwd_pending & ~pull_pending & (has_data | ~expects_data) &
      (cancelled | (go_seen & ~need_ext))));
  assign timeout_ready = timed_out & waiting;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      answer_log[lane]   = rsp_apply[lane] && answer[lane].log;
      answer_class[lane] = answer[lane].log_class;
    end
  end

endmodule
