// Unit testbench of the tag pipeline with models of every unit around it.
module tb_iny_tag;

  import iny_pkg::*;

  // Two replay entries of each bank are kept for parked snoops (microarchitecture notes, Replay buffer).
  localparam int unsigned AxiReplayEntries = ReplayDepth - 2;

  localparam int MaxOps = 8192;
  localparam int MaxSnoops = 2048;
  localparam int SnoopParkBound = 40;  // cycles from an install to the parked snoop's answer
  localparam int WrWaitBound = 24;  // cycles from a write-tracker retire to the waiting op's decision
  localparam int AllocWakeBound = 10;  // cycles from the end of an allocation hold to the waiting op's decision
  localparam int ClaimDelay = 3;  // cycles from the S0 claim of a write entry to its use or return in S3
  localparam int RecallBound = 4;  // cycles from a weak recall to the return of every unclaimed slot
  localparam int TimeoutTicks = 8;  // ticks of TIMEOUT_TICK after which a busy tracker times out

  // ROWS OF THE SNOOP TABLE
  typedef enum int {
    ROW_WT_DIRTY_NEW,
    ROW_WT_CLEAN_NEW,
    ROW_WT_DIRTY_ISSUED,
    ROW_WT_CLEAN_ISSUED,
    ROW_WT_OTHER,
    ROW_RT_NO_GO,
    ROW_M,
    ROW_E,
    ROW_S,
    ROW_I,
    NumRows
  } snoop_row_e;

  typedef enum int {
    WT_DATA,
    WT_ISSUE,
    WT_PULL,
    WT_RETIRE,
    WT_GONE
  } wt_stage_e;

  typedef struct {
    line_op_t op;
    int bank;
    int not_before;
    int entry;  // S0 handshake cycle
    bit decided;
    int decide_cycle;
    bit first_hit;  // line found in S, E or M at the first lookup
  } op_rec_t;

  typedef struct {
    snoop_op_t op;
    int bank;
    int not_before;
    int entry;
    bit answered;
    int answer_cycle;
    d2h_rsp_op_e rsp;
    snoop_row_e row;
  } snoop_rec_t;

  typedef struct {
    bit busy;
    rd_alloc_t alloc;
    bit go;  // go_received as driven this cycle
    go_state_e go_state;
    int go_at;  // -1 while held
    bit data;
    int data_at;
    bit queued;  // install request raised
    int install_cycle;
    int retire_cycle;
  } rt_rec_t;

  typedef struct {
    bit busy;
    bit retiring;  // pulse driven this cycle
    wr_alloc_t alloc;
    bit data_in;  // buffer written by the data bank
    bit issued;
    bit committed;
    bit data_left;
    wt_stage_e stage;
    int next_at;
    bit hold;
    int retire_at;  // forced retire cycle, -1 for none
    int retired_cycle;
    int last_retire;  // kept across reallocation
    int alloc_cycle;
    int issue_cycle;
    int commit_cycle;
    bit drop;  // retires after issue without a pull
    bit cancelled;
  } wt_rec_t;

  typedef struct {
    data_op_t op;
    int ready_at;
  } dq_entry_t;

  // CLOCK, RESET AND INTERFACES
  logic clk;
  logic rst_n;
  int   cycle;

  iny_lineop_if lineop ();
  iny_dataop_if dataop ();
  iny_rt_if rt ();
  iny_wt_if wt ();
  iny_snp_if snp ();
  iny_maint_if maint ();
  iny_cmpl_if cmpl ();
  iny_csr_if csr ();
  iny_event_if events ();

  iny_tag u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .lineop(lineop),
      .dataop(dataop),
      .rt    (rt),
      .wt    (wt),
      .snp   (snp),
      .maint (maint),
      .cmpl  (cmpl),
      .csr   (csr),
      .events(events)
  );

  // S3 FLAG CHECK
  // The bound checker of the top level, here against the flags the models drive.
  iny_tag_flags_chk u_flags_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s3_valid({
        u_dut.g_bank[3].u_bank.s3_valid,
        u_dut.g_bank[2].u_bank.s3_valid,
        u_dut.g_bank[1].u_bank.s3_valid,
        u_dut.g_bank[0].u_bank.s3_valid
      }),
      .rt_match({
        u_dut.g_bank[3].u_bank.s3.rt_match,
        u_dut.g_bank[2].u_bank.s3.rt_match,
        u_dut.g_bank[1].u_bank.s3.rt_match,
        u_dut.g_bank[0].u_bank.s3.rt_match
      }),
      .rt_idx({
        u_dut.g_bank[3].u_bank.s3.rt_idx,
        u_dut.g_bank[2].u_bank.s3.rt_idx,
        u_dut.g_bank[1].u_bank.s3.rt_idx,
        u_dut.g_bank[0].u_bank.s3.rt_idx
      }),
      .wt_match({
        u_dut.g_bank[3].u_bank.s3.wt_match,
        u_dut.g_bank[2].u_bank.s3.wt_match,
        u_dut.g_bank[1].u_bank.s3.wt_match,
        u_dut.g_bank[0].u_bank.s3.wt_match
      }),
      .wt_idx({
        u_dut.g_bank[3].u_bank.s3.wt_idx,
        u_dut.g_bank[2].u_bank.s3.wt_idx,
        u_dut.g_bank[1].u_bank.s3.wt_idx,
        u_dut.g_bank[0].u_bank.s3.wt_idx
      }),
      .clf_match({
        u_dut.g_bank[3].u_bank.s3.clf_match,
        u_dut.g_bank[2].u_bank.s3.clf_match,
        u_dut.g_bank[1].u_bank.s3.clf_match,
        u_dut.g_bank[0].u_bank.s3.clf_match
      }),
      .clf_idx({
        u_dut.g_bank[3].u_bank.s3.clf_idx,
        u_dut.g_bank[2].u_bank.s3.clf_idx,
        u_dut.g_bank[1].u_bank.s3.clf_idx,
        u_dut.g_bank[0].u_bank.s3.clf_idx
      }),
      .rt_flags({
        u_dut.g_bank[3].u_bank.rt_flags,
        u_dut.g_bank[2].u_bank.rt_flags,
        u_dut.g_bank[1].u_bank.rt_flags,
        u_dut.g_bank[0].u_bank.rt_flags
      }),
      .wt_flags({
        u_dut.g_bank[3].u_bank.wt_flags,
        u_dut.g_bank[2].u_bank.wt_flags,
        u_dut.g_bank[1].u_bank.wt_flags,
        u_dut.g_bank[0].u_bank.wt_flags
      }),
      .wt_retiring_s3({
        u_dut.g_bank[3].u_bank.u_flags.wt_retiring_now,
        u_dut.g_bank[2].u_bank.u_flags.wt_retiring_now,
        u_dut.g_bank[1].u_bank.u_flags.wt_retiring_now,
        u_dut.g_bank[0].u_bank.u_flags.wt_retiring_now
      }),
      .clf_orphaned_s3({
        u_dut.g_bank[3].u_bank.clf_orphaned_s3,
        u_dut.g_bank[2].u_bank.clf_orphaned_s3,
        u_dut.g_bank[1].u_bank.clf_orphaned_s3,
        u_dut.g_bank[0].u_bank.clf_orphaned_s3
      }),
      .clf_retiring_s3({
        u_dut.g_bank[3].u_bank.u_flags.clf_retiring_now,
        u_dut.g_bank[2].u_bank.u_flags.clf_retiring_now,
        u_dut.g_bank[1].u_bank.u_flags.clf_retiring_now,
        u_dut.g_bank[0].u_bank.u_flags.clf_retiring_now
      }),
      .rt_busy(rt.busy),
      .rt_go_received(rt.go_received),
      .rt_orphaned(rt.orphaned),
      .wt_busy(wt.busy),
      .wt_is_evict(wt.is_evict),
      .wt_is_dirty(wt.is_dirty),
      .wt_req_issued(wt.req_issued),
      .wt_pull_committed(wt.pull_committed),
      .wt_data_left(wt.data_left),
      .wt_orphaned(wt.orphaned),
      .wt_retiring(wt.retiring),
      .clf_orphaned(maint.clf_orphaned),
      .clf_retiring(maint.clf_retiring)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // TEST CONTROL
  string test_name;
  int unsigned seed;
  int unsigned rng;
  int errors;
  int event_errors;
  string first_error;
  string first_event_error;
  int max_cycles;
  bit running;  // models active after reset
  bit trace;  // +trace prints every decision

  // OPERATIONS AND SNOOPS
  op_rec_t ops[MaxOps];
  int num_ops;
  int port_q[NumPorts][$];
  int port_rq[NumPorts][$];  // reads, on their own lane when split_lanes is set
  bit split_lanes;
  int pending[$];  // accepted AXI ops not yet decided
  int s0_id[NumBanks][4];  // AXI op in S0 by cycle modulo 4
  int trigger_id;  // AXI op whose handshake schedules a write-tracker retire
  int trigger_snoop;
  int trigger_wt;
  int trigger_offset;
  int trigger_cycle;

  snoop_rec_t snoops[MaxSnoops];
  int num_snoops;
  int snp_q[NumBanks][$];
  int snp_pending[$];
  int row_hits[NumRows];

  // PORT RESOURCES
  bit rob_used[NumPorts][RobDepth];
  bit wbuf_used[NumPorts][WbufDepth];
  bit release_owed[NumPorts][WbufDepth];
  int rob_next[NumPorts];

  // snoops offered and announced by drive() in the cycle before
  int snp_offered_id[NumBanks] = '{default: -1};
  int snp_announced_id[NumBanks] = '{default: -1};

  // CACHE MODEL
  line_state_e cache_state[NumBanks][SetsPerBank][NumWays];
  line_addr_t cache_line[NumBanks][SetsPerBank][NumWays];

  // PSEUDO-LRU MODEL
  // One tree per set, heap-ordered, cleared by the recovery sweep. A touch points every node on the way's path
  // away from it, and the victim walk follows a node's bit (1 is right) unless that side holds only P ways.
  // Victims are checked against it only where plru_exact is set, because the sweep test keeps lines the tree
  // model does not follow.
  bit plru_model[NumBanks][SetsPerBank][NumWays-1];
  bit plru_exact;

  // READ TRACKERS
  rt_rec_t rts[NumBanks][RdTrkPerBank];
  int install_q[NumBanks][$];
  int rt_limit[NumBanks];
  int rt_free_now[NumBanks];  // tracker taken by an allocation this cycle, -1 for none
  bit rt_match_v[NumBanks];
  int rt_match_i[NumBanks];
  bit rt_hold;  // new trackers get neither GO nor data
  int alloc_hold_from;  // free_valid of every bank low in these cycles, as the H2D error lane holds it
  int alloc_hold_to;
  int hold_trigger_id;  // AXI op whose handshake places the allocation hold
  int hold_lead;  // hold cycles before the op's first S3
  int hold_len;
  bit hold_line[line_addr_t];  // same for one line
  go_state_e go_override[line_addr_t];
  int go_lat_min;
  int go_lat_max;
  int go_err_pct;
  int go_i_pct;

  // WRITE TRACKERS
  wt_rec_t wts[NumWrTrk];
  bit wt_match_v[NumBanks];
  int wt_match_i[NumBanks];
  int wt_prefer;  // refilled first whenever it is free
  int wt_exp_idx;  // entry the allocation under check must use

  // TRACKER CHANGES
  // The tracker units send the bank one issue, one pull commit and two GOs per bank for each edge, and retire
  // one write tracker per lane (index modulo 2) a cycle. The models keep to that and drive the indexes a
  // cycle after the edge, as the units register them.
  int wt_issue_now;  // tracker issued at the last edge, -1 for none
  int wt_commit_now;
  int go_now[NumBanks][2];
  bit link_active_last;

  // ENTRIES HELD BY THE BANKS
  // Each bank's write and victim register as the model fills them, -1 for empty. A claim shows as the write
  // register going empty without an allocation, one cycle after the S0 edge.
  int w_reg[NumBanks];
  int v_reg[NumBanks];
  int refill_w_now[NumBanks];  // refill driven this cycle, -1 for none
  int refill_v_now[NumBanks];
  bit refill_hold;  // no register is refilled
  bit refill_hold_victim[NumBanks];
  bit wt_held[NumWrTrk];  // in a bank register or claimed by an op in flight
  int held_since[NumWrTrk];
  int claim_at[NumBanks][8];  // entry claimed in S0 at cycle c, kept at c % 8, -1 for none
  bit claim_weak_at[NumBanks][8];
  int claims[NumBanks];
  int returns[NumBanks];
  int wt_allocs_now;  // banks allocating in this cycle
  int wt_allocs_max;
  bit held_drop_now;

  // WEAK SLOTS
  // The model grants one slot per cycle, round robin, while slots out and weak trackers are below
  // WEAK_WRITE_CAP. A bank granted in this cycle still shows its registered want, so it is skipped.
  bit slot_reg[NumBanks];
  int slot_since[NumBanks];
  int bank_slots[NumBanks];  // granted and not consumed or returned
  int slots_out;
  int weak_busy;
  int weak_busy_max;
  int weak_grant_now;  // bank granted this cycle, -1 for none
  int weak_rr;
  bit weak_grant_hold;
  bit weak_recall_now;
  bit weak_recall_next;
  int recall_cycle;
  bit slot_s3_return[NumBanks];  // S3 gives a claimed slot back this cycle

  // TIMEOUTS
  int wt_life_max;  // longest tracker life from allocation to retire
  bit wt_hold_line[line_addr_t];  // new trackers of the line stay before issue
  int wt_issue_max;
  int wt_pull_max;

  // DATA QUEUES
  dq_entry_t dq[NumBanks][$];
  bit credit_next[NumBanks];
  int dq_delay_max;

  // MAINTENANCE AND CONTROL
  int sweep_set[NumBanks];
  bit flushing;  // whole-cache flush: MOP_FLUSH per set, flush_hold high
  int flush_set[NumBanks];
  bit flush_busy[NumBanks];  // flush op of the bank in the pipeline
  int flush_evictions;
  int flush_agains;
  line_addr_t swept_lost[$];  // lines reported by sweep_lost
  bit sweeping;
  csr_ctrl_t ctrl;
  bit link_active;

  // STATISTICS
  int exp_evictions[NumBanks];
  int evict_now[NumBanks];  // model evictions decided this cycle
  string evict_what[NumBanks];
  bit evict_late[NumBanks];  // the line may have left at an earlier pass
  int early_drops[NumBanks];
  int seen_evictions[NumBanks];
  int seen_lookups[NumBanks];
  int exp_lookups[NumBanks];
  int held_now[NumBanks];  // accepted AXI ops and parked snoops not yet decided
  int held_max[NumBanks];
  int held_axi[NumBanks];  // accepted AXI ops not yet decided
  int covered[string];  // checked decisions by kind

  // ERRORS AND RANDOM NUMBERS
  function automatic void err(string msg);
    string full;
    full = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors == 0) first_error = full;
    errors++;
    if (errors <= 40) $display("ERROR %s", full);
  endfunction

  // Performance-event errors are counted apart so that a decision error leads the verdict.
  function automatic void err_event(string msg);
    string full;
    full = $sformatf("cycle %0d: %s", cycle, msg);
    if (event_errors == 0) first_event_error = full;
    event_errors++;
    if (event_errors <= 10) $display("ERROR %s", full);
  endfunction

  function automatic int unsigned rnd(int unsigned n);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (n == 0) ? 0 : rng % n;
  endfunction

  function automatic void note_covered(string what);
    if (covered.exists(what)) covered[what]++;
    else covered[what] = 1;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd(hi - lo + 1));
  endfunction

  function automatic string hex(line_addr_t line);
    return $sformatf("%0h", line);
  endfunction

  // CACHE MODEL HELPERS
  function automatic void plru_touch(int b, int set, int way);
    int node = 0;
    for (int level = WayW - 1; level >= 0; level--) begin
      bit right = way[level];
      plru_model[b][set][node] = !right;
      node = 2 * node + 1 + int'(right);
    end
  endfunction

  function automatic bit plru_open(int b, int set, int node);
    if (node >= NumWays - 1) return cache_state[b][set][node-(NumWays-1)] != LINE_P;
    return plru_open(b, set, 2 * node + 1) || plru_open(b, set, 2 * node + 2);
  endfunction

  function automatic int plru_victim(int b, int set);
    int node = 0;
    while (node < NumWays - 1) begin
      bit right = plru_model[b][set][node] ? plru_open(b, set, 2 * node + 2) : !plru_open(b, set, 2 * node + 1);
      node = 2 * node + 1 + int'(right);
    end
    return node - (NumWays - 1);
  endfunction

  function automatic int find_way(int b, line_addr_t line);
    set_t set = set_of(line);
    for (int w = 0; w < NumWays; w++) begin
      if (cache_state[b][set][w] != LINE_I && cache_line[b][set][w] == line) return w;
    end
    return -1;
  endfunction

  function automatic bit is_valid_state(line_state_e st);
    return st == LINE_S || st == LINE_E || st == LINE_M;
  endfunction

  function automatic bit is_write_class(lop_kind_e kind);
    return kind == LOP_WR_WEAK || kind == LOP_WR_STRONG || kind == LOP_FLUSH;
  endfunction

  // Oldest undecided AXI op of a line, -1 for none.
  function automatic int oldest_pending(line_addr_t line);
    int best = -1;
    foreach (pending[i]) begin
      int id = pending[i];
      if (ops[id].op.line == line && (best < 0 || ops[id].entry < ops[best].entry)) best = id;
    end
    return best;
  endfunction

  // A clean line may already be gone under the silent policy while the write at its head waits.
  function automatic bit maybe_dropped(int b, int set, int way, int except_id);
    line_addr_t line;
    int head;
    if (!(cache_state[b][set][way] == LINE_S || cache_state[b][set][way] == LINE_E)) return 0;
    if (clean_policy_e'(ctrl.clean_policy) != CLEAN_SILENT && ctrl.clean_policy != 2'd3) return 0;
    line = cache_line[b][set][way];
    head = oldest_pending(line);
    return head >= 0 && head != except_id && ops[head].op.kind inside {LOP_WR_WEAK, LOP_WR_STRONG};
  endfunction

  function automatic bit clean_silent();
    return ctrl.clean_policy == CLEAN_SILENT || ctrl.clean_policy == 2'd3;
  endfunction

  function automatic int rt_busy_line(int b, line_addr_t line);
    for (int i = 0; i < RdTrkPerBank; i++) begin
      if (rts[b][i].busy && rts[b][i].alloc.line == line) return i;
    end
    return -1;
  endfunction

  // Write tracker of the line that decisions of this cycle may use.
  function automatic int wt_live_line(line_addr_t line);
    for (int i = 0; i < NumWrTrk; i++) begin
      if (wts[i].busy && !wts[i].retiring && wts[i].alloc.line == line) return i;
    end
    return -1;
  endfunction

  function automatic int rt_busy_count(int b);
    int n = 0;
    for (int i = 0; i < RdTrkPerBank; i++) n += int'(rts[b][i].busy);
    return n;
  endfunction

  // PORT AND SNOOP STIMULUS
  function automatic int push_op(int port, lop_kind_e kind, line_addr_t line, bit full, int not_before);
    int id = num_ops;
    line_op_t op;
    op = '0;
    op.kind = kind;
    op.line = line;
    op.full = (kind == LOP_FLUSH) ? 1'b0 : full;
    op.port = port_t'(port);
    if (kind == LOP_READ) begin
      int slot = -1;
      for (int k = 0; k < RobDepth; k++) begin
        int s = (rob_next[port] + k) % RobDepth;
        if (!rob_used[port][s]) begin
          slot = s;
          break;
        end
      end
      if (slot < 0) begin
        err($sformatf("testbench: port %0d has no free reorder slot", port));
        return -1;
      end
      rob_used[port][slot] = 1'b1;
      rob_next[port] = (slot + 1) % RobDepth;
      op.rob_slot = rob_slot_t'(slot);
    end else begin
      int idx = -1;
      for (int k = 0; k < WbufDepth; k++) begin
        if (!wbuf_used[port][k]) begin
          idx = k;
          break;
        end
      end
      if (idx < 0) begin
        err($sformatf("testbench: port %0d has no free write-buffer line", port));
        return -1;
      end
      wbuf_used[port][idx] = 1'b1;
      op.wbuf_idx = wbuf_idx_t'(idx);
      op.burst = burst_t'(idx);
    end
    if (num_ops >= MaxOps) begin
      err("testbench: operation table full");
      return -1;
    end
    ops[id].op = op;
    ops[id].bank = int'(bank_of(line));
    ops[id].not_before = not_before;
    ops[id].entry = -1;
    ops[id].decided = 1'b0;
    ops[id].decide_cycle = -1;
    ops[id].first_hit = 1'b0;
    num_ops++;
    if (split_lanes && kind == LOP_READ) port_rq[port].push_back(id);
    else port_q[port].push_back(id);
    return id;
  endfunction

  function automatic int free_wbuf_count(int port);
    int n = 0;
    for (int k = 0; k < WbufDepth; k++) n += int'(!wbuf_used[port][k]);
    return n;
  endfunction

  function automatic bit snoop_outstanding(line_addr_t line);
    foreach (snp_pending[i]) if (snoops[snp_pending[i]].op.line == line) return 1;
    for (int b = 0; b < NumBanks; b++) begin
      foreach (snp_q[b][i]) if (snoops[snp_q[b][i]].op.line == line) return 1;
    end
    return 0;
  endfunction

  function automatic int free_snp_trk();
    bit used[NumSnpTrk];
    for (int k = 0; k < NumSnpTrk; k++) used[k] = 1'b0;
    foreach (snp_pending[i]) used[snoops[snp_pending[i]].op.snp_trk] = 1'b1;
    for (int b = 0; b < NumBanks; b++) foreach (snp_q[b][i]) used[snoops[snp_q[b][i]].op.snp_trk] = 1'b1;
    for (int k = 0; k < NumSnpTrk; k++) begin
      int s = (num_snoops + k) % NumSnpTrk;
      if (!used[s]) return s;
    end
    return 0;
  endfunction

  function automatic int push_snoop(h2d_req_op_e opcode, line_addr_t line, int not_before);
    int id = num_snoops;
    int b = int'(bank_of(line));
    if (num_snoops >= MaxSnoops) begin
      err("testbench: snoop table full");
      return -1;
    end
    snoops[id].op.snp_trk = snp_trk_t'(free_snp_trk());
    snoops[id].op.opcode = opcode;
    snoops[id].op.line = line;
    snoops[id].op.uqid = uqid_t'('h800 + id);
    snoops[id].bank = b;
    snoops[id].not_before = not_before;
    snoops[id].entry = -1;
    snoops[id].answered = 1'b0;
    snoops[id].answer_cycle = -1;
    num_snoops++;
    snp_q[b].push_back(id);
    return id;
  endfunction

  // Write tracker already in flight for a line that is not cached.
  function automatic void preload_wt(int idx, line_addr_t line, d2h_req_op_e opcode, bit issued, bit committed);
    wt_rec_t w;
    w.busy = 1'b1;
    w.retiring = 1'b0;
    w.alloc = '0;
    w.alloc.opcode = opcode;
    w.alloc.line = line;
    w.alloc.victim = opcode inside {D2H_DIRTY_EVICT, D2H_CLEAN_EVICT};
    w.alloc.has_data = opcode != D2H_CLEAN_EVICT_NO_DATA;
    w.data_in = 1'b1;
    w.issued = issued;
    w.committed = committed;
    w.data_left = 1'b0;
    if (committed || (issued && (!w.alloc.has_data || opcode != D2H_DIRTY_EVICT))) w.stage = WT_RETIRE;
    else w.stage = issued ? WT_PULL : WT_ISSUE;
    w.next_at = 0;
    w.hold = 1'b1;
    w.retire_at = -1;
    w.retired_cycle = -1;
    w.last_retire = -1;
    w.drop = opcode inside {D2H_CLEAN_EVICT, D2H_CLEAN_EVICT_NO_DATA};
    w.cancelled = 1'b0;
    if (wts[idx].busy || wt_held[idx]) err($sformatf("testbench: write tracker %0d is busy or held by a bank", idx));
    wts[idx] = w;
  endfunction

  // INPUT DRIVERS
  function automatic install_t install_of(int b, int idx);
    install_t inst;
    inst = '0;
    inst.rd_trk = rd_trk_t'(idx);
    inst.line = rts[b][idx].alloc.line;
    inst.way = rts[b][idx].alloc.way;
    inst.go_state = rts[b][idx].go_state;
    inst.kind = rts[b][idx].alloc.kind;
    inst.full = rts[b][idx].alloc.full;
    inst.port = rts[b][idx].alloc.port;
    inst.rob_slot = rts[b][idx].alloc.rob_slot;
    inst.wbuf_idx = rts[b][idx].alloc.wbuf_idx;
    inst.burst = rts[b][idx].alloc.burst;
    return inst;
  endfunction

  function automatic int op_lane(int port, line_op_t op);
    return 2 * port + ((op.kind == LOP_READ) ? 0 : 1);
  endfunction

  task automatic drive();
    // control
    csr.ctrl = ctrl;
    csr.ports_open = running && !sweeping;
    csr.link_active = link_active;
    csr.flush_hold = flushing;

    // ports
    lineop.valid = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int l = 0; l < NumOpLanes; l++) lineop.op[b][l] = '0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (running && port_q[p].size() != 0 && ops[port_q[p][0]].not_before <= cycle) begin
        int id = port_q[p][0];
        int lane = op_lane(p, ops[id].op);
        lineop.valid[ops[id].bank][lane] = 1'b1;
        lineop.op[ops[id].bank][lane] = ops[id].op;
      end
      if (running && port_rq[p].size() != 0 && ops[port_rq[p][0]].not_before <= cycle) begin
        int id = port_rq[p][0];
        int lane = op_lane(p, ops[id].op);
        lineop.valid[ops[id].bank][lane] = 1'b1;
        lineop.op[ops[id].bank][lane] = ops[id].op;
      end
    end

    // data queues
    dataop.credit = '0;
    for (int b = 0; b < NumBanks; b++) dataop.credit[b] = credit_next[b];

    // read trackers
    for (int b = 0; b < NumBanks; b++) begin
      int busy_count = 0;
      int free_idx = -1;
      rt.match_valid[b] = rt_match_v[b];
      rt.match_idx[b]   = rd_trk_t'(rt_match_i[b]);
      for (int i = 0; i < RdTrkPerBank; i++) begin
        busy_count += int'(rts[b][i].busy);
        if (!rts[b][i].busy && free_idx < 0) free_idx = i;
      end
      rt_free_now[b]   = (running && busy_count < rt_limit[b] && !(cycle >= alloc_hold_from && cycle <= alloc_hold_to)) ?
          free_idx : -1;
      rt.free_valid[b] = rt_free_now[b] >= 0;
      if (running && install_q[b].size() != 0) begin
        rt.install_valid[b] = 1'b1;
        rt.install[b] = install_of(b, install_q[b][0]);
      end else begin
        rt.install_valid[b] = 1'b0;
        rt.install[b] = '0;
      end
      for (int i = 0; i < RdTrkPerBank; i++) begin
        int cqid = int'(rd_cqid(bank_t'(b), rd_trk_t'(i)));
        rt.busy[cqid[7:0]] = rts[b][i].busy;
        rt.go_received[cqid[7:0]] = rts[b][i].busy && rts[b][i].go;
      end
    end
    rt.orphaned = '0;
    rt.at_limit = '0;
    rt.data_done = '0;
    for (int b = 0; b < NumBanks; b++) begin
      rt.change[b] = '0;
      for (int lane = 0; lane < 2; lane++) begin
        rt.change[b].go_valid[lane] = go_now[b][lane] >= 0;
        rt.change[b].go_idx[lane] = rd_trk_t'((go_now[b][lane] >= 0) ? go_now[b][lane] : 0);
      end
      rt.change[b].link_abort = !link_active_last;
    end
    link_active_last = link_active;

    // write trackers; a free tracker shows the flags of an unissued DirtyEvict
    for (int b = 0; b < NumBanks; b++) begin
      wt.match_valid[b] = wt_match_v[b];
      wt.match_idx[b]   = wr_trk_t'(wt_match_i[b]);
    end
    for (int i = 0; i < NumWrTrk; i++) begin
      wt.busy[i] = wts[i].busy;
      wt.retiring[i] = wts[i].retiring;
      if (wts[i].busy) begin
        wt.is_evict[i] = wts[i].alloc.opcode inside {D2H_DIRTY_EVICT, D2H_CLEAN_EVICT, D2H_CLEAN_EVICT_NO_DATA};
        wt.is_dirty[i] = wts[i].alloc.opcode == D2H_DIRTY_EVICT;
        wt.req_issued[i] = wts[i].issued;
        wt.pull_committed[i] = wts[i].committed;
        wt.data_left[i] = wts[i].data_left;
      end else begin
        wt.is_evict[i] = 1'b1;
        wt.is_dirty[i] = 1'b1;
        wt.req_issued[i] = 1'b0;
        wt.pull_committed[i] = 1'b0;
        wt.data_left[i] = 1'b0;
      end
    end
    wt.orphaned = '0;
    wt.change = '0;
    wt.change.issue_valid = wt_issue_now >= 0;
    wt.change.issue_idx = wr_trk_t'((wt_issue_now >= 0) ? wt_issue_now : 0);
    wt.change.commit_valid = wt_commit_now >= 0;
    wt.change.commit_idx = wr_trk_t'((wt_commit_now >= 0) ? wt_commit_now : 0);
    for (int i = 0; i < NumWrTrk; i++) begin
      if (wts[i].retiring) begin
        wt.change.retire_valid[i%2] = 1'b1;
        wt.change.retire_idx[i%2] = wr_trk_t'(i);
      end
    end
    wt.refill_write = '0;
    wt.refill_victim = '0;
    for (int b = 0; b < NumBanks; b++) begin
      wt.refill_idx[b] = wr_trk_t'(rnd(NumWrTrk));
      if (refill_w_now[b] >= 0) begin
        wt.refill_write[b] = 1'b1;
        wt.refill_idx[b]   = wr_trk_t'(refill_w_now[b]);
      end else if (refill_v_now[b] >= 0) begin
        wt.refill_victim[b] = 1'b1;
        wt.refill_idx[b]    = wr_trk_t'(refill_v_now[b]);
      end
    end
    wt.held_drop = held_drop_now;
    wt.weak_grant = '0;
    if (weak_grant_now >= 0) wt.weak_grant[weak_grant_now] = 1'b1;
    wt.weak_recall = weak_recall_now;

    // snoops
    // As from the snoop unit, a snoop is offered only after it was announced in the cycle before, with the tag
    // half of its set, and then until it is taken.
    for (int b = 0; b < NumBanks; b++) begin
      int head = (snp_q[b].size() != 0) ? snp_q[b][0] : -1;
      bit offer = running && head >= 0 && snoops[head].not_before <= cycle &&
          (head == snp_offered_id[b] || head == snp_announced_id[b]);
      int next = offer ? 1 : 0;
      if (offer) begin
        snp.op_valid[b] = 1'b1;
        snp.op[b] = snoops[head].op;
      end else begin
        snp.op_valid[b] = 1'b0;
        snp.op[b] = '0;
      end
      snp_offered_id[b] = offer ? head : -1;
      snp_announced_id[b] = -1;
      snp.next_valid[b] = 1'b0;
      snp.next_half[b] = 1'b0;
      if (running && snp_q[b].size() > next && snoops[snp_q[b][next]].not_before <= cycle + 1) begin
        snp_announced_id[b] = snp_q[b][next];
        snp.next_valid[b] = 1'b1;
        snp.next_half[b] = set_of(snoops[snp_q[b][next]].op.line)[0];
      end
    end

    // maintenance: the recovery sweep, the whole-cache flush one set at a time, idle CLFlush trackers
    for (int b = 0; b < NumBanks; b++) begin
      if (flushing) begin
        maint.op_valid[b] = running && !flush_busy[b] && flush_set[b] < SetsPerBank;
        maint.op[b].kind  = MOP_FLUSH;
        maint.op[b].set   = set_t'(flush_set[b] % SetsPerBank);
      end else begin
        maint.op_valid[b] = running && sweeping && sweep_set[b] < SetsPerBank;
        maint.op[b].kind  = MOP_INVALIDATE;
        maint.op[b].set   = set_t'(sweep_set[b] % SetsPerBank);
      end
      maint.match_valid[b] = 1'b0;
      maint.match_idx[b] = '0;
    end
    maint.clf_busy = '0;
    maint.clf_retiring = '0;
    maint.clf_orphaned = '0;
    maint.clf_free_valid = '0;
    maint.clf_free_idx = '0;
    maint.cache_flushed_pending = 1'b0;
  endtask

  // SCOREBOARD: ONE S3 DECISION PER BANK AND CYCLE
  function automatic void count_eviction(int b, string what, bit late = 1'b0);
    exp_evictions[b]++;
    evict_now[b]++;
    evict_what[b] = what;
    evict_late[b] = late;
    if (trace) $display("TRACE %0d bank %0d model eviction: %s", cycle, b, what);
  endfunction

  // A clean line under the silent policy may leave at a pass that shows no other output.
  function automatic bit any_maybe_dropped(int b);
    foreach (pending[i]) begin
      int id = pending[i];
      int way;
      if (ops[id].bank != b || !(ops[id].op.kind inside {LOP_WR_WEAK, LOP_WR_STRONG})) continue;
      way = find_way(b, ops[id].op.line);
      if (way >= 0 && maybe_dropped(b, set_of(ops[id].op.line), way, -1)) return 1;
    end
    return 0;
  endfunction

  task automatic check_eviction_event(int b);
    if (events.eviction[b] && evict_now[b] == 0) begin
      if (any_maybe_dropped(b)) early_drops[b]++;
      else err_event($sformatf("bank %0d: eviction event with no line leaving", b));
    end else if (!events.eviction[b] && evict_now[b] != 0) begin
      if (evict_late[b] && early_drops[b] > 0) early_drops[b]--;
      else err_event($sformatf("bank %0d: no eviction event for %s", b, evict_what[b]));
    end
  endtask

  task automatic expect_dop(int b, data_op_t dop, bit dv, dop_kind_e kind, string what);
    if (!dv) err($sformatf("bank %0d: %s without a data op (%s expected)", b, what, kind.name()));
    else if (dop.kind != kind)
      err($sformatf("bank %0d: %s pushed %s, %s expected", b, what, dop.kind.name(), kind.name()));
  endtask

  // Checks the victim of an allocation and counts its eviction. ok is low on an illegal choice.
  task automatic check_victim(int b, int c, line_addr_t line, int way, string what, output bit ok, output bit needs_wt,
                              output bit needs_dop, output d2h_req_op_e evict_op, output line_addr_t victim_line);
    set_t set = set_of(line);
    int lowest_invalid = -1;
    line_state_e st;
    ok = 1'b1;
    needs_wt = 1'b0;
    needs_dop = 1'b0;
    evict_op = D2H_DIRTY_EVICT;
    victim_line = cache_line[b][set][way];
    for (int w = 0; w < NumWays; w++) begin
      if (cache_state[b][set][w] == LINE_I && lowest_invalid < 0) lowest_invalid = w;
    end
    st = cache_state[b][set][way];
    if (st == LINE_P) begin
      err($sformatf("bank %0d set %0d: %s of %s took way %0d, which waits for a fill", b, set, what, hex(line), way));
      ok = 1'b0;
      return;
    end
    if (maybe_dropped(b, set, way, -1)) begin
      if (lowest_invalid >= 0 && way > lowest_invalid) begin
        err($sformatf(
            "bank %0d set %0d: %s of %s took way %0d, lowest invalid way is %0d",
            b,
            set,
            what,
            hex(
                line
            ),
            way,
            lowest_invalid
            ));
        ok = 1'b0;
      end
      count_eviction(b, "victim, line dropped by its write", 1'b1);
      return;
    end
    if (st == LINE_I) begin
      if (way != lowest_invalid) begin
        err($sformatf(
            "bank %0d set %0d: %s of %s took invalid way %0d, lowest invalid way is %0d",
            b,
            set,
            what,
            hex(
                line
            ),
            way,
            lowest_invalid
            ));
        ok = 1'b0;
      end
      return;
    end
    if (lowest_invalid >= 0) begin
      err($sformatf(
          "bank %0d set %0d: %s of %s evicted way %0d (%s) while way %0d is invalid",
          b,
          set,
          what,
          hex(
              line
          ),
          way,
          st.name(),
          lowest_invalid
          ));
      ok = 1'b0;
    end
    if (plru_exact && lowest_invalid < 0 && way != plru_victim(b, set)) begin
      err($sformatf("bank %0d set %0d: %s of %s took way %0d, the pseudo-LRU victim is way %0d", b, set, what,
                    hex(line), way, plru_victim(b, set)));
      ok = 1'b0;
    end
    count_eviction(b, "victim");
    note_covered($sformatf("victim %s", st.name()));
    if (st == LINE_M) begin
      needs_wt  = 1'b1;
      needs_dop = 1'b1;
      evict_op  = D2H_DIRTY_EVICT;
    end else if (ctrl.clean_policy == CLEAN_EVICT_NO_DATA) begin
      needs_wt = 1'b1;
      evict_op = D2H_CLEAN_EVICT_NO_DATA;
    end else if (ctrl.clean_policy == CLEAN_EVICT) begin
      needs_wt  = 1'b1;
      needs_dop = 1'b1;
      evict_op  = D2H_CLEAN_EVICT;
    end
  endtask

  task automatic check_evict_alloc(int b, bit wav, wr_alloc_t wa, bit dv, data_op_t dop, bit needs_wt, bit needs_dop,
                                   d2h_req_op_e evict_op, line_addr_t victim_line, int way, string what);
    if (!needs_wt) begin
      if (wav)
        err($sformatf(
            "bank %0d: %s allocated write tracker %s for a victim that leaves silently", b, what, wa.opcode.name()));
      if (dv) err($sformatf("bank %0d: %s pushed %s, no data op expected", b, what, dop.kind.name()));
      return;
    end
    if (!wav) begin
      err($sformatf(
          "bank %0d: %s evicted %s without a write tracker (%s expected)", b, what, hex(victim_line), evict_op.name()));
      return;
    end
    if (wa.opcode != evict_op || wa.line != victim_line || wa.complete || wa.weak_write ||
        wa.has_data != (evict_op != D2H_CLEAN_EVICT_NO_DATA) || (needs_dop && !wa.victim))
      err($sformatf(
          "bank %0d: %s evict allocation %s line %s victim %0b has_data %0b complete %0b, expected %s line %s",
          b,
          what,
          wa.opcode.name(),
          hex(
              wa.line
          ),
          wa.victim,
          wa.has_data,
          wa.complete,
          evict_op.name(),
          hex(
              victim_line
          )
          ));
    if (needs_dop) begin
      expect_dop(b, dop, dv, DOP_VICTIM, what);
      if (dv && dop.kind == DOP_VICTIM && (dop.set != set_of(
              victim_line
          ) || int'(dop.way) != way || int'(dop.wr_trk) != wt_exp_idx || dop.line != victim_line))
        err($sformatf(
            "bank %0d: %s DOP_VICTIM set %0d way %0d wr_trk %0d line %s, expected %0d %0d %0d %s",
            b,
            what,
            dop.set,
            dop.way,
            dop.wr_trk,
            hex(
                dop.line
            ),
            set_of(
                victim_line
            ),
            way,
            wt_exp_idx,
            hex(
                victim_line
            )
            ));
    end else if (dv) begin
      err($sformatf("bank %0d: %s pushed %s, no data op expected", b, what, dop.kind.name()));
    end
  endtask

  task automatic alloc_wt(int b, int c, wr_alloc_t wa);
    int idx = wt_exp_idx;
    if (idx < 0) return;
    if (wts[idx].busy) begin
      err($sformatf("bank %0d: write tracker %0d allocated while busy", b, idx));
      return;
    end
    wt_held[idx] = 1'b0;
    wt_allocs_now++;
    if (wa.weak_write) begin
      weak_busy++;
      if (weak_busy > weak_busy_max) weak_busy_max = weak_busy;
      bank_slots[b]--;
      slots_out--;
    end
    if (trace) $display("TRACE %0d bank %0d wt %0d alloc %s %s", c, b, idx, wa.opcode.name(), hex(wa.line));
    wts[idx].busy = 1'b1;
    wts[idx].retiring = 1'b0;
    wts[idx].alloc = wa;
    wts[idx].data_in = 1'b0;
    wts[idx].issued = 1'b0;
    wts[idx].committed = 1'b0;
    wts[idx].data_left = 1'b0;
    wts[idx].stage = WT_DATA;
    wts[idx].next_at = c + 1;
    wts[idx].hold = wt_hold_line.exists(wa.line);
    wts[idx].retire_at = -1;
    wts[idx].retired_cycle = -1;
    wts[idx].alloc_cycle = c;
    wts[idx].issue_cycle = -1;
    wts[idx].commit_cycle = -1;
    wts[idx].drop = 1'b0;
    wts[idx].cancelled = 1'b0;
  endtask

  task automatic alloc_rt(int b, int c, rd_alloc_t ra);
    int idx = rt_free_now[b];
    go_state_e gs;
    int pick;
    if (idx < 0) return;
    rts[b][idx].busy = 1'b1;
    rts[b][idx].alloc = ra;
    rts[b][idx].go = 1'b0;
    rts[b][idx].data = 1'b0;
    rts[b][idx].queued = 1'b0;
    rts[b][idx].install_cycle = -1;
    rts[b][idx].retire_cycle = -1;
    pick = int'(rnd(100));
    if (ra.opcode == D2H_RD_OWN || ra.opcode == D2H_RD_OWN_NO_DATA) begin
      gs = (pick < go_err_pct) ? GO_ERR : (pick < 50) ? GO_M : GO_E;
    end else if (ra.opcode == D2H_RD_SHARED) begin
      gs = (pick < go_err_pct) ? GO_ERR : (pick < go_err_pct + go_i_pct) ? GO_I : GO_S;
    end else begin
      gs = (pick < go_err_pct) ? GO_ERR : (pick < go_err_pct + go_i_pct) ? GO_I : (pick < 40) ? GO_M :
          (pick < 70) ? GO_E : GO_S;
    end
    if (go_override.exists(ra.line)) gs = go_override[ra.line];
    rts[b][idx].go_state = gs;
    if (rt_hold || hold_line.exists(ra.line)) begin
      rts[b][idx].go_at   = -1;
      rts[b][idx].data_at = -1;
    end else begin
      rts[b][idx].go_at   = c + rnd_range(go_lat_min, go_lat_max);
      rts[b][idx].data_at = c + rnd_range(go_lat_min, go_lat_max);
    end
  endtask

  task automatic check_install(int b, int c, bit dv, data_op_t dop, bit cv, completion_t cm, int idx);
    rt_rec_t t = rts[b][idx];
    line_addr_t line = t.alloc.line;
    set_t set = set_of(line);
    int way = int'(t.alloc.way);
    bit own = t.alloc.kind == LOP_WR_OWN;
    bit keeps = t.go_state inside {GO_M, GO_E, GO_S};
    line_state_e next;
    if (!t.busy) begin
      err($sformatf("bank %0d: retire of free read tracker %0d", b, idx));
      return;
    end
    if (t.install_cycle != c - 3)
      err($sformatf(
          "bank %0d: read tracker %0d retired at %0d, its install entered S0 at %0d", b, idx, c, t.install_cycle));
    if (cache_state[b][set][way] != LINE_P || cache_line[b][set][way] != line)
      err($sformatf(
          "bank %0d: install of %s into way %0d, which the model holds as %s %s",
          b,
          hex(
              line
          ),
          way,
          cache_state[b][set][way].name(),
          hex(
              cache_line[b][set][way]
          )
          ));
    expect_dop(b, dop, dv, DOP_INSTALL, $sformatf("install of read tracker %0d", idx));
    if (dv && dop.kind == DOP_INSTALL) begin
      if (int'(dop.rd_trk) != idx || dop.set != set || int'(dop.way) != way || dop.line != line || dop.port != t.alloc.port)
        err($sformatf(
            "bank %0d: DOP_INSTALL rd_trk %0d set %0d way %0d line %s port %0d, expected %0d %0d %0d %s %0d",
            b,
            dop.rd_trk,
            dop.set,
            dop.way,
            hex(
                dop.line
            ),
            dop.port,
            idx,
            set,
            way,
            hex(
                line
            ),
            t.alloc.port
            ));
      if (dop.write_array != keeps)
        err($sformatf("bank %0d: DOP_INSTALL write_array %0b for GO %s", b, dop.write_array, t.go_state.name()));
      if (dop.forward != !own)
        err($sformatf("bank %0d: DOP_INSTALL forward %0b for %s", b, dop.forward, t.alloc.kind.name()));
      if (!own && dop.rob_slot != t.alloc.rob_slot)
        err($sformatf("bank %0d: DOP_INSTALL rob_slot %0d, expected %0d", b, dop.rob_slot, t.alloc.rob_slot));
      if (own && dop.wbuf_idx != t.alloc.wbuf_idx)
        err($sformatf("bank %0d: DOP_INSTALL wbuf_idx %0d, expected %0d", b, dop.wbuf_idx, t.alloc.wbuf_idx));
      if (dop.error != (t.go_state == GO_ERR))
        err($sformatf("bank %0d: DOP_INSTALL error %0b for GO %s", b, dop.error, t.go_state.name()));
      if (dop.poison) err($sformatf("bank %0d: DOP_INSTALL poison set for clean fill data", b));
      if (own && t.go_state != GO_ERR && !dop.merge) err($sformatf("bank %0d: ownership install without merge", b));
      if (!own && dop.merge) err($sformatf("bank %0d: read install with merge", b));
      if (own && t.go_state == GO_ERR && !dop.merge) release_owed[t.alloc.port][t.alloc.wbuf_idx] = 1'b1;
    end
    if (own) begin
      if (!cv) err($sformatf("bank %0d: ownership install of %s without completion", b, hex(line)));
      else if (cm.port != t.alloc.port || cm.burst != t.alloc.burst || cm.error != (t.go_state == GO_ERR) ||
               cm.weak_write)
        err($sformatf(
            "bank %0d: install completion port %0d burst %0d error %0b weak %0b, expected %0d %0d %0b 0",
            b,
            cm.port,
            cm.burst,
            cm.error,
            cm.weak_write,
            t.alloc.port,
            t.alloc.burst,
            t.go_state == GO_ERR
            ));
    end else if (cv) begin
      err($sformatf("bank %0d: read install with a completion", b));
    end
    if (!keeps) next = LINE_I;
    else if (own) next = LINE_M;
    else if (t.go_state == GO_M) next = LINE_M;
    else if (t.go_state == GO_E) next = LINE_E;
    else next = LINE_S;
    note_covered($sformatf("install %s %s", t.alloc.kind.name(), t.go_state.name()));
    cache_state[b][set][way] = next;
    cache_line[b][set][way] = line;
    rts[b][idx].busy = 1'b0;
    rts[b][idx].go = 1'b0;
    rts[b][idx].retire_cycle = c;
  endtask

  // Expected answer of a snoop from the model.
  task automatic snoop_expect(int b, snoop_rec_t s, line_state_e st, output snoop_row_e row, output d2h_rsp_op_e rsp,
                              output snoop_src_e source, output line_state_e next, output int wt_idx, output bit cancel,
                              output bit take);
    int w = wt_live_line(s.op.line);
    int r = rt_busy_line(b, s.op.line);
    wt_idx = w;
    cancel = 1'b0;
    take   = 1'b0;
    source = SNP_SRC_NONE;
    next   = st;
    if (w >= 0) begin
      bit evict = wts[w].alloc.opcode inside {D2H_DIRTY_EVICT, D2H_CLEAN_EVICT, D2H_CLEAN_EVICT_NO_DATA};
      bit dirty = wts[w].alloc.opcode == D2H_DIRTY_EVICT;
      // An earlier snoop already took the data, so this one finds the line as that snoop left it.
      if (dirty && wts[w].data_left) begin
        row = ROW_WT_OTHER;
        rsp = RSP_I_HIT_I;
      end else if (dirty && !wts[w].issued) begin
        row = ROW_WT_DIRTY_NEW;
        rsp = RSP_I_FWD_M;
        cancel = 1'b1;
        take = 1'b1;
        source = SNP_SRC_WRITE_TRACKER;
      end else if (evict && !dirty && !wts[w].issued) begin
        row = ROW_WT_CLEAN_NEW;
        rsp = RSP_I_HIT_SE;
        cancel = 1'b1;
      end else if (dirty && !wts[w].committed) begin
        row = ROW_WT_DIRTY_ISSUED;
        rsp = RSP_I_FWD_M;
        take = 1'b1;
        source = SNP_SRC_WRITE_TRACKER;
      end else if (evict && !dirty && !wts[w].committed) begin
        row = ROW_WT_CLEAN_ISSUED;
        rsp = RSP_I_HIT_SE;
      end else begin
        row = ROW_WT_OTHER;
        rsp = RSP_I_HIT_I;
      end
      return;
    end
    if (r >= 0) begin
      row = ROW_RT_NO_GO;
      rsp = RSP_I_HIT_I;
      return;
    end
    case (st)
      LINE_M: begin
        row = ROW_M;
        source = SNP_SRC_ARRAY;
        rsp = (s.op.opcode == SNP_DATA) ? RSP_S_FWD_M : RSP_I_FWD_M;
        next = (s.op.opcode == SNP_DATA) ? LINE_S : LINE_I;
      end
      LINE_E: begin
        row  = ROW_E;
        rsp  = (s.op.opcode == SNP_INV) ? RSP_I_HIT_SE : (s.op.opcode == SNP_DATA) ? RSP_S_HIT_SE : RSP_V_HIT_V;
        next = (s.op.opcode == SNP_INV) ? LINE_I : (s.op.opcode == SNP_DATA) ? LINE_S : LINE_E;
      end
      LINE_S: begin
        row  = ROW_S;
        rsp  = (s.op.opcode == SNP_INV) ? RSP_I_HIT_SE : (s.op.opcode == SNP_DATA) ? RSP_S_HIT_SE : RSP_V_HIT_V;
        next = (s.op.opcode == SNP_INV) ? LINE_I : LINE_S;
      end
      default: begin
        row = ROW_I;
        rsp = RSP_I_HIT_I;
      end
    endcase
  endtask

  task automatic check_snoop(int b, int c, bit dv, data_op_t dop, snoop_result_t sr);
    int sid = -1;
    int pos = -1;
    int way;
    set_t set;
    line_state_e st;
    snoop_row_e row;
    d2h_rsp_op_e rsp;
    snoop_src_e source;
    line_state_e next;
    int w;
    bit cancel;
    bit take;
    bit alt_ok = 1'b0;
    bit wsv = wt.snoop_valid[b];
    foreach (snp_pending[i]) begin
      int id = snp_pending[i];
      if (snoops[id].bank == b && snoops[id].op.snp_trk == sr.snp_trk) begin
        sid = id;
        pos = i;
      end
    end
    if (sid < 0) begin
      err($sformatf("bank %0d: snoop result for snp_trk %0d, which has no snoop in the bank", b, sr.snp_trk));
      return;
    end
    set = set_of(snoops[sid].op.line);
    way = find_way(b, snoops[sid].op.line);
    st  = (way >= 0) ? cache_state[b][set][way] : LINE_I;
    snoop_expect(b, snoops[sid], st, row, rsp, source, next, w, cancel, take);
    if (w < 0 && rt_busy_line(b, snoops[sid].op.line) >= 0 && rts[b][rt_busy_line(b, snoops[sid].op.line)].go) begin
      err($sformatf(
          "bank %0d: snoop of %s answered %s while its read tracker has the GO and no install",
          b,
          hex(
              snoops[sid].op.line
          ),
          sr.rsp.name()
          ));
    end
    // A silently dropped clean line answers as I.
    if (w < 0 && way >= 0 && maybe_dropped(b, set, way, -1) && sr.rsp == RSP_I_HIT_I && rsp != RSP_I_HIT_I) begin
      alt_ok = 1'b1;
      row = ROW_I;
      rsp = RSP_I_HIT_I;
      source = SNP_SRC_NONE;
      next = LINE_I;
      count_eviction(b, "write drop seen by a snoop", 1'b1);
    end
    if (sr.rsp != rsp) begin
      err($sformatf(
          "bank %0d: snoop %s of %s answered %s, expected %s (row %s)",
          b,
          snoops[sid].op.opcode.name(),
          hex(
              snoops[sid].op.line
          ),
          sr.rsp.name(),
          rsp.name(),
          row.name()
          ));
      $display("  snoop entered S0 at %0d; dut snoop_valid %0b idx %0d", snoops[sid].entry, wsv, wt.snoop_idx[b]);
      for (int i = 0; i < NumWrTrk; i++) begin
        if (wts[i].alloc.line == snoops[sid].op.line && (wts[i].busy || wts[i].last_retire >= snoops[sid].entry - 4))
          $display(
              "  write tracker %0d %s busy %0b retiring %0b alloc %0d issued %0b@%0d committed %0b@%0d retired %0d data_left %0b cancelled %0b",
              i,
              wts[i].alloc.opcode.name(),
              wts[i].busy,
              wts[i].retiring,
              wts[i].alloc_cycle,
              wts[i].issued,
              wts[i].issue_cycle,
              wts[i].committed,
              wts[i].commit_cycle,
              wts[i].last_retire,
              wts[i].data_left,
              wts[i].cancelled
          );
      end
    end
    if (sr.source != source)
      err($sformatf(
          "bank %0d: snoop of %s data source %s, expected %s",
          b,
          hex(
              snoops[sid].op.line
          ),
          sr.source.name(),
          source.name()
          ));
    if (w >= 0) begin
      if (!wsv || int'(wt.snoop_idx[b]) != w)
        err($sformatf(
            "bank %0d: snoop of %s found write tracker %0d but snoop_valid %0b idx %0d",
            b,
            hex(
                snoops[sid].op.line
            ),
            w,
            wsv,
            wt.snoop_idx[b]
            ));
      else if (wt.snoop_cancel[b] != cancel || wt.snoop_take_data[b] != take)
        err($sformatf(
            "bank %0d: snoop on write tracker %0d cancel %0b take %0b, expected %0b %0b",
            b,
            w,
            wt.snoop_cancel[b],
            wt.snoop_take_data[b],
            cancel,
            take
            ));
      else if (take && wt.snoop_uqid[b] != snoops[sid].op.uqid)
        err($sformatf(
            "bank %0d: snoop data from write tracker %0d carries UQID %0h, the snoop has %0h",
            b,
            w,
            wt.snoop_uqid[b],
            snoops[sid].op.uqid
            ));
    end else if (wsv) begin
      err($sformatf(
          "bank %0d: snoop of %s acted on write tracker %0d (line %s busy %0b retiring %0b), which does not hold it",
          b,
          hex(
              snoops[sid].op.line
          ),
          wt.snoop_idx[b],
          hex(
              wts[wt.snoop_idx[b]].alloc.line
          ),
          wts[wt.snoop_idx[b]].busy,
          wts[wt.snoop_idx[b]].retiring
          ));
    end
    if (source == SNP_SRC_ARRAY) begin
      expect_dop(b, dop, dv, DOP_SNOOP, "snoop");
      if (dv && dop.kind == DOP_SNOOP &&
          (dop.set != set || int'(dop.way) != way || dop.snp_trk != sr.snp_trk || dop.line != snoops[sid].op.line))
        err($sformatf(
            "bank %0d: DOP_SNOOP set %0d way %0d snp_trk %0d, expected %0d %0d %0d",
            b,
            dop.set,
            dop.way,
            dop.snp_trk,
            set,
            way,
            sr.snp_trk
            ));
    end else if (dv) begin
      err($sformatf("bank %0d: snoop of %s pushed %s, no data op expected", b, hex(snoops[sid].op.line), dop.kind.name()
          ));
    end

    // apply
    if (way >= 0 && w < 0) begin
      cache_state[b][set][way] = next;
    end
    if (w >= 0 && wsv && int'(wt.snoop_idx[b]) == w) begin
      if (wt.snoop_cancel[b]) begin
        wts[w].cancelled = 1'b1;
        wts[w].retire_at = c + 1;
      end
      if (wt.snoop_take_data[b]) wts[w].data_left = 1'b1;
    end
    if (trace)
      $display(
          "TRACE %0d bank %0d snoop %s %s -> %s row %s wt %0d snoop_valid %0b idx %0d cancel %0b take %0b",
          c,
          b,
          snoops[sid].op.opcode.name(),
          hex(
              snoops[sid].op.line
          ),
          sr.rsp.name(),
          row.name(),
          w,
          wsv,
          wt.snoop_idx[b],
          wt.snoop_cancel[b],
          wt.snoop_take_data[b]
      );
    // A snoop answered at its first S3 is in the fast class, one that parked and was woken in the waiting class.
    if (sr.waited != (c != snoops[sid].entry + 3))
      err($sformatf("bank %0d: snoop of %s entered S0 at %0d, answered at %0d with waited %0b", b,
                    hex(snoops[sid].op.line), snoops[sid].entry, c, sr.waited));
    if (sr.waited) note_covered("snoop answered after a wake");
    snoops[sid].answered = 1'b1;
    snoops[sid].answer_cycle = c;
    snoops[sid].rsp = sr.rsp;
    snoops[sid].row = row;
    row_hits[row]++;
    note_covered($sformatf("snoop %s %s", row.name(), snoops[sid].op.opcode.name()));
    snp_pending.delete(pos);
    if (alt_ok) $display("NOTE cycle %0d: snoop of %s answered from the dropped line", c, hex(snoops[sid].op.line));
  endtask

  function automatic int find_op(int b, bit read, int port, int index);
    foreach (pending[i]) begin
      int id = pending[i];
      if (ops[id].bank == b && int'(ops[id].op.port) == port) begin
        if (read && ops[id].op.kind == LOP_READ && int'(ops[id].op.rob_slot) == index) return id;
        if (!read && ops[id].op.kind != LOP_READ && int'(ops[id].op.wbuf_idx) == index) return id;
      end
    end
    return -1;
  endfunction

  task automatic mark_decided(int id, int c);
    note_covered($sformatf("decision %s", ops[id].op.kind.name()));
    if (trace)
      $display(
          "TRACE %0d bank %0d op %0d %s %s port %0d entry %0d decided",
          c,
          ops[id].bank,
          id,
          ops[id].op.kind.name(),
          hex(
              ops[id].op.line
          ),
          ops[id].op.port,
          ops[id].entry
      );
    ops[id].decided = 1'b1;
    ops[id].decide_cycle = c;
    foreach (pending[i]) begin
      if (pending[i] == id) begin
        pending.delete(i);
        break;
      end
    end
  endtask

  task automatic check_axi(int b, int c, bit dv, data_op_t dop, bit rav, rd_alloc_t ra, bit wav, wr_alloc_t wa, bit cv,
                           completion_t cm);
    int id = -1;
    bit evict_step = 1'b0;
    line_addr_t line;
    set_t set;
    int way;
    line_state_e st;
    lop_kind_e kind;
    string what;
    int head;

    // identify the op from its outputs
    if (rav) begin
      id =
          find_op(b, ra.kind == LOP_READ, int'(ra.port), (ra.kind == LOP_READ) ? int'(ra.rob_slot) : int'(ra.wbuf_idx));
      if (id < 0) begin
        err($sformatf(
            "bank %0d: read tracker allocated for %s port %0d slot %0d, no such op waits",
            b,
            ra.kind.name(),
            ra.port,
            (ra.kind == LOP_READ) ? ra.rob_slot : ra.wbuf_idx
            ));
        return;
      end
    end else if (dv && dop.kind inside {DOP_READ_PORT, DOP_ERROR_PORT}) begin
      id = find_op(b, 1'b1, int'(dop.port), int'(dop.rob_slot));
    end else if (dv && dop.kind inside {DOP_WRITE_PORT, DOP_COPY_WRITE, DOP_RELEASE}) begin
      id = find_op(b, 1'b0, int'(dop.port), int'(dop.wbuf_idx));
      if (id < 0 && dop.kind == DOP_RELEASE && release_owed[dop.port][dop.wbuf_idx]) begin
        release_owed[dop.port][dop.wbuf_idx] = 1'b0;
        if (rav || wav || cv) err($sformatf("bank %0d: DOP_RELEASE together with other outputs", b));
        return;
      end
    end else if (wav) begin
      id = oldest_pending(wa.line);
      evict_step = 1'b1;
      if (id >= 0 && ops[id].bank != b) id = -1;
    end else if (cv) begin
      err($sformatf("bank %0d: completion port %0d burst %0d with no decision", b, cm.port, cm.burst));
      return;
    end
    if (id < 0) begin
      if (dv || rav || wav || cv)
        err($sformatf(
            "bank %0d: outputs (dop %0b %s, rt %0b, wt %0b %s, cmpl %0b) match no waiting op",
            b,
            dv,
            dop.kind.name(),
            rav,
            wav,
            wa.opcode.name(),
            cv
            ));
      return;
    end

    line = ops[id].op.line;
    set  = set_of(line);
    kind = ops[id].op.kind;
    what = $sformatf("%s of %s (port %0d, op %0d)", kind.name(), hex(line), ops[id].op.port, id);
    head = oldest_pending(line);
    if (head != id)
      err($sformatf(
          "bank %0d: %s decided ahead of older op %0d (%s) to the line", b, what, head, ops[head].op.kind.name()));
    if (rt_busy_line(b, line) >= 0)
      err($sformatf("bank %0d: %s decided while read tracker %0d of the line is busy", b, what, rt_busy_line(b, line)));
    if (wt_live_line(line) >= 0)
      err($sformatf("bank %0d: %s decided while write tracker %0d of the line is busy", b, what, wt_live_line(line)));
    way = find_way(b, line);
    st  = (way >= 0) ? cache_state[b][set][way] : LINE_I;
    if (st == LINE_P) begin
      err($sformatf("bank %0d: %s decided while the line waits for a fill", b, what));
      return;
    end

    // write classes with the line present leave it first
    if (is_write_class(kind) && way >= 0 && st != LINE_I) begin
      bit drop = (st != LINE_M) && clean_silent();
      if (drop && wav && wa.complete) begin
        cache_state[b][set][way] = LINE_I;
        count_eviction(b, "write drop", 1'b1);
        st  = LINE_I;
        way = -1;
      end else if (drop) begin
        err($sformatf("bank %0d: %s on a clean line: unexpected outputs", b, what));
        return;
      end else begin
        bit ok;
        d2h_req_op_e evict_op = (st == LINE_M) ? D2H_DIRTY_EVICT :
            (ctrl.clean_policy == CLEAN_EVICT_NO_DATA) ? D2H_CLEAN_EVICT_NO_DATA : D2H_CLEAN_EVICT;
        bit needs_dop = evict_op != D2H_CLEAN_EVICT_NO_DATA;
        if (rav || cv)
          err($sformatf("bank %0d: %s on a %s line: read tracker %0b completion %0b", b, what, st.name(), rav, cv));
        check_evict_alloc(b, wav, wa, dv, dop, 1'b1, needs_dop, evict_op, line, way, what);
        if (wav) begin
          alloc_wt(b, c, wa);
          cache_state[b][set][way] = LINE_I;
          count_eviction(b, "write evict");
          note_covered($sformatf("write class evicts %s line", st.name()));
        end
        return;
      end
    end
    if (evict_step && !is_write_class(kind)) begin
      err($sformatf("bank %0d: write tracker %s for %s without a read tracker", b, wa.opcode.name(), what));
      return;
    end

    case (kind)
      LOP_READ: begin
        if (is_valid_state(st)) begin
          expect_dop(b, dop, dv, DOP_READ_PORT, what);
          if (dv && dop.kind == DOP_READ_PORT &&
              (dop.set != set || int'(dop.way) != way || dop.port != ops[id].op.port ||
               dop.rob_slot != ops[id].op.rob_slot || dop.line != line))
            err($sformatf(
                "bank %0d: %s DOP_READ_PORT set %0d way %0d port %0d slot %0d, expected %0d %0d %0d %0d",
                b,
                what,
                dop.set,
                dop.way,
                dop.port,
                dop.rob_slot,
                set,
                way,
                ops[id].op.port,
                ops[id].op.rob_slot
                ));
          if (rav || wav || cv)
            err($sformatf("bank %0d: %s hit %s with tracker or completion outputs", b, what, st.name()));
          plru_touch(b, set, way);
          note_covered("read hit");
        end else begin
          if (!rav) begin
            err($sformatf("bank %0d: %s missed without a read tracker (dop %0b %s)", b, what, dv, dop.kind.name()));
            return;
          end
          check_miss(b, c, id, ra, dv, dop, wav, wa, what);
          if (cv) err($sformatf("bank %0d: %s miss with a completion", b, what));
          note_covered("read miss");
        end
      end
      LOP_WR_OWN: begin
        if (st == LINE_M || st == LINE_E) begin
          expect_dop(b, dop, dv, DOP_WRITE_PORT, what);
          if (dv && dop.kind == DOP_WRITE_PORT &&
              (dop.set != set || int'(dop.way) != way || dop.port != ops[id].op.port ||
               dop.wbuf_idx != ops[id].op.wbuf_idx || dop.full != ops[id].op.full || dop.line != line))
            err($sformatf(
                "bank %0d: %s DOP_WRITE_PORT set %0d way %0d port %0d wbuf %0d full %0b, expected %0d %0d %0d %0d %0b",
                b,
                what,
                dop.set,
                dop.way,
                dop.port,
                dop.wbuf_idx,
                dop.full,
                set,
                way,
                ops[id].op.port,
                ops[id].op.wbuf_idx,
                ops[id].op.full
                ));
          if (!cv) err($sformatf("bank %0d: %s hit %s without completion", b, what, st.name()));
          else if (cm.port != ops[id].op.port || cm.burst != ops[id].op.burst || cm.error || cm.weak_write)
            err($sformatf(
                "bank %0d: %s completion port %0d burst %0d error %0b weak %0b",
                b,
                what,
                cm.port,
                cm.burst,
                cm.error,
                cm.weak_write
                ));
          if (rav || wav) err($sformatf("bank %0d: %s hit with tracker outputs", b, what));
          cache_state[b][set][way] = LINE_M;
          plru_touch(b, set, way);
          note_covered($sformatf("ownership hit %s", st.name()));
        end else begin
          if (!rav) begin
            err($sformatf("bank %0d: %s on a %s line without a read tracker", b, what, st.name()));
            return;
          end
          if (cv) err($sformatf("bank %0d: %s on a %s line with a completion", b, what, st.name()));
          if (st == LINE_S) begin
            if (int'(ra.way) != way)
              err($sformatf("bank %0d: %s on S way %0d allocated way %0d", b, what, way, ra.way));
            if (dv) err($sformatf("bank %0d: %s on an S line pushed %s", b, what, dop.kind.name()));
            if (wav) err($sformatf("bank %0d: %s on an S line allocated a write tracker", b, what));
            check_rd_alloc(b, id, ra, what);
            count_eviction(b, "ownership drop of S");
            cache_state[b][set][way] = LINE_P;
            plru_touch(b, set, way);
            alloc_rt(b, c, ra);
            note_covered("ownership hit S");
          end else begin
            check_miss(b, c, id, ra, dv, dop, wav, wa, what);
            note_covered("ownership miss");
          end
        end
      end
      default: begin
        // weak and strong writes with the line absent
        bit is_weak = kind == LOP_WR_WEAK;
        d2h_req_op_e op_exp = is_weak ? (ops[id].op.full ? D2H_WO_WR_INV_F : D2H_WO_WR_INV) :
            (ops[id].op.full ? D2H_ITOM_WR : D2H_WR_INV);
        if (kind == LOP_FLUSH) begin
          err($sformatf("bank %0d: %s: flush ops are not driven by this testbench", b, what));
          return;
        end
        if (!wav) begin
          err($sformatf("bank %0d: %s with the line absent and no write tracker", b, what));
          return;
        end
        if (wa.opcode != op_exp || wa.line != line || wa.victim || !wa.has_data || !wa.complete ||
            wa.weak_write != is_weak || wa.port != ops[id].op.port || wa.burst != ops[id].op.burst)
          err($sformatf(
              "bank %0d: %s allocation %s line %s victim %0b has_data %0b complete %0b weak %0b port %0d burst %0d, expected %s",
              b,
              what,
              wa.opcode.name(),
              hex(
                  wa.line
              ),
              wa.victim,
              wa.has_data,
              wa.complete,
              wa.weak_write,
              wa.port,
              wa.burst,
              op_exp.name()
              ));
        expect_dop(b, dop, dv, DOP_COPY_WRITE, what);
        if (dv && dop.kind == DOP_COPY_WRITE &&
            (dop.port != ops[id].op.port || dop.wbuf_idx != ops[id].op.wbuf_idx || int'(dop.wr_trk) != wt_exp_idx ||
             dop.line != line))
          err($sformatf(
              "bank %0d: %s DOP_COPY_WRITE port %0d wbuf %0d wr_trk %0d, expected %0d %0d %0d",
              b,
              what,
              dop.port,
              dop.wbuf_idx,
              dop.wr_trk,
              ops[id].op.port,
              ops[id].op.wbuf_idx,
              wt_exp_idx
              ));
        if (rav || cv) err($sformatf("bank %0d: %s with read tracker or completion outputs", b, what));
        note_covered($sformatf("write tracker %s", op_exp.name()));
        alloc_wt(b, c, wa);
      end
    endcase
    mark_decided(id, c);
  endtask

  task automatic check_rd_alloc(int b, int id, rd_alloc_t ra, string what);
    d2h_req_op_e op_exp;
    if (ops[id].op.kind == LOP_READ) op_exp = ctrl.rd_shared ? D2H_RD_SHARED : D2H_RD_ANY;
    else op_exp = ops[id].op.full ? D2H_RD_OWN_NO_DATA : D2H_RD_OWN;
    if (ra.opcode != op_exp || ra.line != ops[id].op.line || ra.kind != ops[id].op.kind || ra.port != ops[id].op.port)
      err($sformatf(
          "bank %0d: %s read tracker %s line %s kind %s port %0d, expected %s",
          b,
          what,
          ra.opcode.name(),
          hex(
              ra.line
          ),
          ra.kind.name(),
          ra.port,
          op_exp.name()
          ));
    if (ops[id].op.kind == LOP_WR_OWN &&
        (ra.full != ops[id].op.full || ra.wbuf_idx != ops[id].op.wbuf_idx || ra.burst != ops[id].op.burst))
      err($sformatf("bank %0d: %s read tracker full %0b wbuf %0d burst %0d", b, what, ra.full, ra.wbuf_idx, ra.burst));
  endtask

  task automatic check_miss(int b, int c, int id, rd_alloc_t ra, bit dv, data_op_t dop, bit wav, wr_alloc_t wa,
                            string what);
    bit ok;
    bit needs_wt;
    bit needs_dop;
    d2h_req_op_e evict_op;
    line_addr_t victim_line;
    set_t set = set_of(ops[id].op.line);
    int way = int'(ra.way);
    check_rd_alloc(b, id, ra, what);
    check_victim(b, c, ops[id].op.line, way, what, ok, needs_wt, needs_dop, evict_op, victim_line);
    check_evict_alloc(b, wav, wa, dv, dop, needs_wt, needs_dop, evict_op, victim_line, way, what);
    if (wav) alloc_wt(b, c, wa);
    cache_state[b][set][way] = LINE_P;
    cache_line[b][set][way]  = ops[id].op.line;
    plru_touch(b, set, way);
    alloc_rt(b, c, ra);
  endtask

  // One MOP_FLUSH result: a line of the set leaves with its evict on the victim entry, or the op comes again.
  // Flush tests hold only M lines, so every line that leaves shows its DirtyEvict.
  task automatic check_flush(int b, int c, bit wav, wr_alloc_t wa, bit dv, data_op_t dop, bit rav, bit cv, bit srv);
    int set = flush_set[b];
    int valid_ways = 0;
    int way = -1;
    if (!flush_busy[b]) err($sformatf("bank %0d: flush result with no flush op in the pipeline", b));
    if (rav || cv || srv) err($sformatf("bank %0d: flush result with tracker, completion or snoop outputs", b));
    for (int w = 0; w < NumWays; w++) begin
      if (cache_state[b][set][w] != LINE_I) valid_ways++;
      if (wav && cache_state[b][set][w] == LINE_M && cache_line[b][set][w] == wa.line) way = w;
    end
    if (wav) begin
      if (way < 0 || wa.opcode != D2H_DIRTY_EVICT || !wa.victim || !wa.has_data || wa.complete)
        err($sformatf("bank %0d set %0d: flush allocated %s for %s, not an M line of the set", b, set,
                      wa.opcode.name(), hex(wa.line)));
      expect_dop(b, dop, dv, DOP_VICTIM, "flush evict");
      if (dv && dop.kind == DOP_VICTIM && (int'(dop.wr_trk) != wt_exp_idx || int'(dop.way) != way))
        err($sformatf("bank %0d: flush DOP_VICTIM way %0d entry %0d, expected %0d %0d", b, dop.way, dop.wr_trk, way,
                      wt_exp_idx));
      if (way >= 0) begin
        cache_state[b][set][way] = LINE_I;
        valid_ways--;
        count_eviction(b, "flush evict");
        alloc_wt(b, c, wa);
        flush_evictions++;
      end
      if (maint.flush_again[b] != (valid_ways != 0))
        err($sformatf("bank %0d set %0d: flush_again %0b with %0d lines left", b, set, maint.flush_again[b],
                      valid_ways));
    end else begin
      if (dv) err($sformatf("bank %0d: flush without an evict pushed %s", b, dop.kind.name()));
      if (valid_ways != 0 && !maint.flush_again[b])
        err($sformatf("bank %0d set %0d: flush done with %0d lines left", b, set, valid_ways));
      if (valid_ways == 0 && maint.flush_again[b]) err($sformatf("bank %0d set %0d: flush again on an empty set", b, set));
      if (valid_ways != 0 && v_reg[b] >= 0)
        err($sformatf("bank %0d set %0d: flush went again with victim entry %0d held", b, set, v_reg[b]));
      if (maint.flush_again[b]) flush_agains++;
    end
    flush_busy[b] = 1'b0;
    if (!maint.flush_again[b]) flush_set[b]++;
  endtask

  task automatic check_s3(int b, int c);
    bit dv = dataop.valid[b];
    data_op_t dop = dataop.op[b];
    bit rav = rt.alloc_valid[b];
    rd_alloc_t ra = rt.alloc[b];
    bit wav = wt.alloc_valid[b];
    wr_alloc_t wa = wt.alloc[b];
    bit cv = cmpl.valid[b];
    completion_t cm = cmpl.cmpl[b];
    bit srv = snp.result_valid[b];
    snoop_result_t sr = snp.result[b];
    bit rrv = rt.retire_valid[b];
    int ridx = int'(rt.retire_idx[b]);

    int cl = claim_at[b][(c+8-ClaimDelay)%8];
    bit clw = claim_weak_at[b][(c+8-ClaimDelay)%8];
    bit retv = wt.return_valid[b];
    bit fl = maint.flush_result[b];
    bit from_claim = wav && !rav && !fl;
    bit used;

    if (rav && rt_free_now[b] < 0) err($sformatf("bank %0d: read tracker allocated with free_valid low", b));
    if (maint.clf_alloc_valid[b] || maint.clf_req[b])
      err($sformatf("bank %0d: CLFlush tracker requested or allocated, no flush was sent", b));
    if (fl && !flushing) err($sformatf("bank %0d: flush result, no MOP_FLUSH was sent", b));
    if (rav && rt_free_now[b] < 0) rav = 1'b0;

    // The write entry claimed three cycles ago is used by this op's own tracker or evict, or given back. Every
    // other allocation takes the victim register.
    wt_exp_idx = -1;
    if (wav) begin
      wt_exp_idx = from_claim ? cl : v_reg[b];
      if (from_claim && cl < 0)
        err($sformatf("bank %0d: %s allocated for a write that claimed no entry", b, wa.opcode.name()));
      else if (!from_claim && v_reg[b] < 0)
        err($sformatf("bank %0d: victim %s allocated with the victim register empty", b, wa.opcode.name()));
      else if (int'(wt.alloc_idx[b]) != wt_exp_idx)
        err($sformatf(
            "bank %0d: %s allocated entry %0d, the %s holds %0d",
            b,
            wa.opcode.name(),
            wt.alloc_idx[b],
            from_claim ? "claim" : "victim register",
            wt_exp_idx
            ));
      if (!from_claim) v_reg[b] = -1;
      if (wa.weak_write && !(from_claim && clw))
        err($sformatf("bank %0d: weak write tracker allocated without a claimed weak slot", b));
    end
    used = wav && from_claim && cl >= 0;
    slot_s3_return[b] = 1'b0;
    if (cl >= 0) begin
      if (!used && !retv)
        err($sformatf("bank %0d: entry %0d claimed at %0d neither used nor returned", b, cl, c - ClaimDelay));
      if (!used && retv && int'(wt.return_idx[b]) != cl)
        err($sformatf("bank %0d: returned entry %0d, the claim holds %0d", b, wt.return_idx[b], cl));
      if (!used && retv) begin
        returns[b]++;
        wt_held[cl] = 1'b0;
        note_covered("claimed entry returned");
      end
      slot_s3_return[b] = clw && !(used && wa.weak_write);
    end
    // an unclaimed write entry goes back once no write has wanted it for two cycles
    if (retv && !(cl >= 0 && !used)) begin
      if (w_reg[b] < 0 || int'(wt.return_idx[b]) != w_reg[b]) begin
        err($sformatf("bank %0d: entry %0d returned, with no claim in S3 and write register %0d", b,
                      wt.return_idx[b], w_reg[b]));
      end else begin
        wt_held[w_reg[b]] = 1'b0;
        w_reg[b] = -1;
        note_covered("idle write entry returned");
      end
    end
    if (fl) begin
      check_flush(b, c, wav, wa, dv, dop, rav, cv, srv);
      return;
    end

    if (rrv) begin
      if (srv || rav || wav) err($sformatf("bank %0d: install S3 with snoop or allocation outputs", b));
      check_install(b, c, dv, dop, cv, cm, ridx);
      return;
    end
    if (srv) begin
      if (rav || wav || cv) err($sformatf("bank %0d: snoop S3 with allocation or completion outputs", b));
      check_snoop(b, c, dv, dop, sr);
      return;
    end
    if (wt.snoop_valid[b]) err($sformatf("bank %0d: wt.snoop_valid without a snoop result", b));
    check_axi(b, c, dv, dop, rav, ra, wav, wa, cv, cm);
  endtask

  // PERFORMANCE EVENTS OF FIRST LOOKUPS
  task automatic check_events(int b, int c);
    int id = s0_id[b][(c+1)%4];
    if (events.eviction[b]) seen_evictions[b]++;
    if (events.lookup[b]) seen_lookups[b]++;
    if (events.hit[b] && events.miss[b]) err_event($sformatf("bank %0d: hit and miss events together", b));
    if (id < 0 || ops[id].entry != c - 3) begin
      if (events.lookup[b] || events.hit[b] || events.miss[b])
        err_event($sformatf(
                  "bank %0d: lookup event %0b hit %0b miss %0b with no AXI op at its first S3",
                  b,
                  events.lookup[b],
                  events.hit[b],
                  events.miss[b]
                  ));
    end else begin
      int way = find_way(b, ops[id].op.line);
      bit hit = way >= 0 && is_valid_state(cache_state[b][set_of(ops[id].op.line)][way]);
      bit either = way >= 0 && maybe_dropped(b, set_of(ops[id].op.line), way, id);
      exp_lookups[b]++;
      ops[id].first_hit = hit;
      if (!events.lookup[b]) err_event($sformatf("bank %0d: no lookup event for op %0d at its first S3", b, id));
      else if (!either && (events.hit[b] != hit || events.miss[b] != !hit))
        err_event($sformatf(
                  "bank %0d: op %0d to %s first lookup hit %0b miss %0b, the line is %s",
                  b,
                  id,
                  hex(
                      ops[id].op.line
                  ),
                  events.hit[b],
                  events.miss[b],
                  (way >= 0) ? cache_state[b][set_of(
                      ops[id].op.line
                  )][way].name() : "absent"
                  ));
      else if (either && events.hit[b] == events.miss[b])
        err_event($sformatf("bank %0d: op %0d lookup without hit or miss", b, id));
    end
  endtask

  // MODEL STEP AT THE END OF EACH CYCLE
  task automatic step();
    int c = cycle;
    bit held_by_snoop[NumWrTrk];
    bit retire_lane_used[2];
    bit forced_due[2];

    wt_issue_now  = -1;
    wt_commit_now = -1;
    for (int b = 0; b < NumBanks; b++) go_now[b] = '{-1, -1};

    // lookups of this cycle, answered next cycle from the trackers as they are now
    for (int b = 0; b < NumBanks; b++) begin
      rt_match_v[b] = 1'b0;
      rt_match_i[b] = int'(rnd(RdTrkPerBank));
      if (rt.lookup_valid[b]) begin
        if (int'(bank_of(rt.lookup_line[b])) != b)
          err($sformatf("bank %0d: read-tracker lookup of %s from another bank", b, hex(rt.lookup_line[b])));
        for (int i = 0; i < RdTrkPerBank; i++) begin
          if (rts[b][i].busy && rts[b][i].alloc.line == rt.lookup_line[b]) begin
            rt_match_v[b] = 1'b1;
            rt_match_i[b] = i;
          end
        end
      end
      wt_match_v[b] = 1'b0;
      wt_match_i[b] = int'(rnd(NumWrTrk));
      if (wt.lookup_valid[b]) begin
        for (int i = 0; i < NumWrTrk; i++) begin
          if (wts[i].busy && wts[i].alloc.line == wt.lookup_line[b]) begin
            wt_match_v[b] = 1'b1;
            wt_match_i[b] = i;
          end
        end
      end
    end

    // handshakes
    for (int b = 0; b < NumBanks; b++) s0_id[b][c%4] = -1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int l = 0; l < NumOpLanes; l++) begin
        if (lineop.ready[b][l] && !lineop.valid[b][l]) err($sformatf("bank %0d lane %0d: ready without valid", b, l));
      end
    end
    for (int q = 0; q < 2 * NumPorts; q++) begin
      int p = q % NumPorts;
      bit reads = q >= NumPorts;
      int head = reads ? ((port_rq[p].size() != 0) ? port_rq[p][0] : -1) : ((port_q[p].size() != 0) ? port_q[p][0] : -1);
      int head_bank = (head >= 0) ? ops[head].bank : 0;
      int head_lane = (head >= 0) ? op_lane(p, ops[head].op) : 0;
      if (head >= 0 && lineop.valid[head_bank][head_lane] && lineop.ready[head_bank][head_lane]) begin
        int id = reads ? port_rq[p].pop_front() : port_q[p].pop_front();
        int b = ops[id].bank;
        if (s0_id[b][c%4] >= 0) err($sformatf("bank %0d: two port ops granted in one cycle", b));
        s0_id[b][c%4] = id;
        ops[id].entry = c;
        pending.push_back(id);
        if (id == trigger_id) begin
          trigger_cycle = c;
          wts[trigger_wt].retire_at = c + trigger_offset;
        end
        if (id == hold_trigger_id) begin
          alloc_hold_from = c + 3 - hold_lead;
          alloc_hold_to   = alloc_hold_from + hold_len - 1;
        end
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      if (snp.op_ready[b] && !snp.op_valid[b]) err($sformatf("bank %0d: snoop ready without valid", b));
      if (snp.op_valid[b] && snp.op_ready[b]) begin
        int id = snp_q[b].pop_front();
        snoops[id].entry = c;
        snp_pending.push_back(id);
        if (id == trigger_snoop) begin
          trigger_cycle = c;
          wts[trigger_wt].retire_at = c + trigger_offset;
        end
      end
      if (rt.install_ready[b] && !rt.install_valid[b]) err($sformatf("bank %0d: install ready without valid", b));
      if (rt.install_valid[b] && rt.install_ready[b]) begin
        int idx = install_q[b].pop_front();
        rts[b][idx].install_cycle = c;
      end
      if (maint.op_ready[b] && !maint.op_valid[b]) err($sformatf("bank %0d: maintenance ready without valid", b));
      if (maint.op_valid[b] && maint.op_ready[b]) begin
        if (flushing) begin
          flush_busy[b] = 1'b1;
        end else begin
          for (int n = 0; n < NumWays - 1; n++) plru_model[b][maint.op[b].set][n] = 1'b0;
          sweep_set[b]++;
        end
      end
      if (maint.sweep_lost[b]) begin
        if (bank_of(maint.sweep_lost_line[b]) != bank_t'(b))
          err($sformatf("bank %0d: sweep lost line %s of another bank", b, hex(maint.sweep_lost_line[b])));
        swept_lost.push_back(maint.sweep_lost_line[b]);
      end
    end

    // held registers: a write register gone empty was claimed in S0 last cycle, with the slot of a weak write
    for (int b = 0; b < NumBanks; b++) begin
      claim_at[b][(c+7)%8] = -1;
      claim_weak_at[b][(c+7)%8] = 1'b0;
      if (w_reg[b] >= 0 && !wt.held_write_valid[b]) begin
        claim_at[b][(c+7)%8] = w_reg[b];
        claims[b]++;
        w_reg[b] = -1;
        if (slot_reg[b] && !wt.weak_slot_valid[b]) begin
          claim_weak_at[b][(c+7)%8] = 1'b1;
          slot_reg[b] = 1'b0;
        end
      end else if (w_reg[b] < 0 && wt.held_write_valid[b]) begin
        err($sformatf("bank %0d: write register valid with no refill", b));
      end
      if (slot_reg[b] != wt.weak_slot_valid[b])
        err($sformatf("bank %0d: weak slot register %0b, the model holds %0b", b, wt.weak_slot_valid[b], slot_reg[b]));
      if ((v_reg[b] >= 0) != wt.held_victim_valid[b])
        err($sformatf("bank %0d: victim register %0b, the model holds entry %0d", b, wt.held_victim_valid[b], v_reg[b]));
      if (wt.weak_want[b] && wt.weak_slot_valid[b]) err($sformatf("bank %0d: weak slot wanted while one is held", b));
    end
    wt_allocs_now = 0;

    // events and decisions
    for (int b = 0; b < NumBanks; b++) check_events(b, c);
    for (int b = 0; b < NumBanks; b++) begin
      evict_now[b] = 0;
      check_s3(b, c);
      check_eviction_event(b);
      if (trace && events.eviction[b]) $display("TRACE %0d bank %0d eviction event", c, b);
    end

    // accepted ops never exceed the replay entries
    for (int b = 0; b < NumBanks; b++) begin
      int n = 0;
      foreach (pending[i]) n += int'(ops[pending[i]].bank == b);
      held_axi[b] = n;
      foreach (snp_pending[i]) n += int'(snoops[snp_pending[i]].bank == b && snoops[snp_pending[i]].entry <= c - 4);
      held_now[b] = n;
      if (n > held_max[b]) held_max[b] = n;
      if (n > ReplayDepth)
        err($sformatf("bank %0d: %0d ops accepted and undecided, more than %0d replay entries", b, n, ReplayDepth));
    end

    // write-tracker lifecycles; a snoop decision holds issue and pull commit
    for (int i = 0; i < NumWrTrk; i++) held_by_snoop[i] = 1'b0;
    for (int b = 0; b < NumBanks; b++) if (wt.snoop_valid[b]) held_by_snoop[wt.snoop_idx[b]] = 1'b1;
    retire_lane_used = '{1'b0, 1'b0};
    forced_due = '{1'b0, 1'b0};
    for (int i = 0; i < NumWrTrk; i++) begin
      if (wts[i].busy && !wts[i].retiring && wts[i].retire_at >= 0 && wts[i].retire_at <= c + 1) forced_due[i%2] = 1'b1;
    end
    for (int i = 0; i < NumWrTrk; i++) begin
      if (!wts[i].busy) continue;
      if (wts[i].retiring) begin
        wts[i].busy = 1'b0;
        wts[i].retiring = 1'b0;
        wts[i].retired_cycle = c;
        wts[i].last_retire = c;
        if (wts[i].alloc.weak_write) weak_busy--;
        if (c - wts[i].alloc_cycle > wt_life_max) wt_life_max = c - wts[i].alloc_cycle;
        if (ctrl.timeout_tick != '0 && c - wts[i].alloc_cycle >= (TimeoutTicks - 1) * int'(ctrl.timeout_tick))
          err($sformatf("write tracker %0d lived %0d cycles, it would time out at TIMEOUT_TICK %0d", i,
                        c - wts[i].alloc_cycle, ctrl.timeout_tick));
        if (trace) $display("TRACE %0d wt %0d retired %s", c, i, hex(wts[i].alloc.line));
        continue;
      end
      if (wts[i].retire_at >= 0) begin
        if (wts[i].retire_at <= c + 1 && !retire_lane_used[i%2]) begin
          wts[i].retiring = 1'b1;
          wts[i].stage = WT_GONE;
          retire_lane_used[i%2] = 1'b1;
        end
        continue;
      end
      if (wts[i].hold) continue;
      case (wts[i].stage)
        WT_DATA: begin
          if (!wts[i].alloc.has_data || wts[i].data_in) begin
            wts[i].stage   = WT_ISSUE;
            wts[i].next_at = c + 1 + int'(rnd(wt_issue_max));
          end
        end
        WT_ISSUE: begin
          if (c >= wts[i].next_at && !held_by_snoop[i] && wt_issue_now < 0) begin
            wt_issue_now = i;
            wts[i].issued = 1'b1;
            wts[i].issue_cycle = c + 1;
            if (wts[i].alloc.has_data && !wts[i].drop) begin
              wts[i].stage   = WT_PULL;
              wts[i].next_at = c + 2 + int'(rnd(wt_pull_max));
            end else begin
              wts[i].stage   = WT_RETIRE;
              wts[i].next_at = c + 2 + int'(rnd(wt_pull_max));
            end
          end
        end
        WT_PULL: begin
          if (c >= wts[i].next_at && !held_by_snoop[i] && wt_commit_now < 0) begin
            wt_commit_now = i;
            wts[i].committed = 1'b1;
            wts[i].commit_cycle = c + 1;
            wts[i].stage = WT_RETIRE;
            wts[i].next_at = c + 1 + int'(rnd(4));
          end
        end
        WT_RETIRE: begin
          if (c >= wts[i].next_at && !retire_lane_used[i%2] && !forced_due[i%2]) begin
            wts[i].retiring = 1'b1;
            wts[i].stage = WT_GONE;
            retire_lane_used[i%2] = 1'b1;
          end
        end
        default: ;
      endcase
    end

    // weak slots back from S3 or from the register
    for (int b = 0; b < NumBanks; b++) begin
      if (wt.weak_return[b]) begin
        if (!slot_s3_return[b]) begin
          if (!slot_reg[b]) err($sformatf("bank %0d: weak slot returned while the bank holds none", b));
          slot_reg[b] = 1'b0;
          note_covered("unclaimed slot returned");
        end
        bank_slots[b]--;
        slots_out--;
      end else if (slot_s3_return[b]) begin
        err($sformatf("bank %0d: claimed weak slot not returned by its S3", b));
      end
      if (bank_slots[b] < 0) err($sformatf("bank %0d: more weak slots used or returned than granted", b));
      slot_s3_return[b] = 1'b0;
    end
    if (recall_cycle >= 0 && c == recall_cycle + RecallBound) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (slot_reg[b] && slot_since[b] <= recall_cycle)
          err($sformatf("bank %0d: weak slot kept %0d cycles after the recall", b, RecallBound));
      end
      recall_cycle = -1;
    end

    // this cycle's refills, grant and link abort take effect at the edge
    for (int b = 0; b < NumBanks; b++) begin
      if (held_drop_now) break;
      if (refill_w_now[b] >= 0) w_reg[b] = refill_w_now[b];
      if (refill_v_now[b] >= 0) v_reg[b] = refill_v_now[b];
    end
    if (weak_grant_now >= 0 && !held_drop_now) begin
      slot_reg[weak_grant_now] = 1'b1;
      slot_since[weak_grant_now] = c;
      bank_slots[weak_grant_now]++;
      slots_out++;
    end
    if (held_drop_now) begin
      for (int b = 0; b < NumBanks; b++) begin
        w_reg[b] = -1;
        v_reg[b] = -1;
        slot_reg[b] = 1'b0;
        bank_slots[b] = 0;
        for (int k = 0; k < 8; k++) claim_at[b][k] = -1;
      end
      for (int i = 0; i < NumWrTrk; i++) wt_held[i] = 1'b0;
      slots_out = 0;
    end

    // refills for the next cycle, one register per bank, the victim register first and the write register only while
    // the bank wants it, from the bank's quarter of the entries, free after this cycle's retires
    for (int b = 0; b < NumBanks; b++) begin
      bit want_w = w_reg[b] < 0 && wt.write_want[b];
      bit want_v = v_reg[b] < 0 && !refill_hold_victim[b];
      int idx = -1;
      refill_w_now[b] = -1;
      refill_v_now[b] = -1;
      if (refill_hold || !(want_w || want_v)) continue;
      if (wt_prefer >= 0 && wt_prefer % NumBanks == b && !wts[wt_prefer].busy && !wt_held[wt_prefer]) idx = wt_prefer;
      for (int i = b; i < NumWrTrk && idx < 0 && wt_prefer < 0; i += NumBanks) if (!wts[i].busy && !wt_held[i]) idx = i;
      if (idx < 0) continue;
      wt_held[idx] = 1'b1;
      held_since[idx] = c + 1;
      if (want_v) refill_v_now[b] = idx;
      else refill_w_now[b] = idx;
    end

    // one weak slot per cycle under the cap, round robin over the banks that want one
    begin
      int last = weak_grant_now;
      weak_grant_now = -1;
      if (!weak_grant_hold && slots_out + weak_busy < int'(ctrl.weak_write_cap)) begin
        for (int k = 0; k < NumBanks; k++) begin
          int b = (weak_rr + k) % NumBanks;
          if (wt.weak_want[b] && b != last) begin
            weak_grant_now = b;
            weak_rr = (b + 1) % NumBanks;
            break;
          end
        end
      end
    end
    weak_recall_now = weak_recall_next;
    if (weak_recall_next) recall_cycle = c + 1;
    weak_recall_next = 1'b0;
    held_drop_now = 1'b0;
    if (wt_allocs_now > wt_allocs_max) wt_allocs_max = wt_allocs_now;

    // read trackers: GO, data and install requests
    for (int b = 0; b < NumBanks; b++) begin
      int lanes = 0;
      for (int i = 0; i < RdTrkPerBank; i++) begin
        bit needs_data;
        if (!rts[b][i].busy) continue;
        needs_data = rts[b][i].alloc.opcode != D2H_RD_OWN_NO_DATA;
        if (!rts[b][i].go && rts[b][i].go_at >= 0 && rts[b][i].go_at <= c + 1 && lanes < 2) begin
          rts[b][i].go = 1'b1;
          go_now[b][lanes] = i;
          lanes++;
        end
        if (!rts[b][i].data && rts[b][i].data_at >= 0 && rts[b][i].data_at <= c + 1) rts[b][i].data = 1'b1;
        if (!rts[b][i].queued && rts[b][i].go && (rts[b][i].data || !needs_data)) begin
          rts[b][i].queued = 1'b1;
          install_q[b].push_back(i);
        end
      end
    end

    // data queues: push, then pop one entry whose delay has run out
    for (int b = 0; b < NumBanks; b++) begin
      credit_next[b] = 1'b0;
      if (dataop.valid[b]) begin
        dq_entry_t e;
        e.op = dataop.op[b];
        e.ready_at = c + 1 + int'(rnd(dq_delay_max));
        dq[b].push_back(e);
        if (dq[b].size() > DataQueueDepth)
          err($sformatf("bank %0d: data queue overflow, %0d entries", b, dq[b].size()));
      end
      if (dq[b].size() != 0 && dq[b][0].ready_at <= c + 1) begin
        dq_entry_t e = dq[b].pop_front();
        credit_next[b] = 1'b1;
        pop_effects(b, e.op);
      end
    end

    // As in the maintenance unit, the link comes up only once every bank reports its trackers and sweep idle.
    if (sweeping && sweep_set[0] >= SetsPerBank && sweep_set[1] >= SetsPerBank && sweep_set[2] >= SetsPerBank &&
        sweep_set[3] >= SetsPerBank && maint.trackers_idle == '1) begin
      sweeping = 1'b0;
      link_active = 1'b1;
    end
    if (c >= max_cycles) begin
      err($sformatf("test ran past %0d cycles", max_cycles));
      report();
    end
  endtask

  task automatic free_rob(int port, int slot, string what);
    if (!rob_used[port][slot]) err($sformatf("%s answers free reorder slot %0d of port %0d", what, slot, port));
    rob_used[port][slot] = 1'b0;
  endtask

  task automatic free_wbuf(int port, int idx, string what);
    if (!wbuf_used[port][idx]) err($sformatf("%s releases free write-buffer line %0d of port %0d", what, idx, port));
    wbuf_used[port][idx] = 1'b0;
  endtask

  task automatic pop_effects(int b, data_op_t op);
    case (op.kind)
      DOP_READ_PORT, DOP_ERROR_PORT: free_rob(int'(op.port), int'(op.rob_slot), op.kind.name());
      DOP_INSTALL: begin
        if (op.forward) free_rob(int'(op.port), int'(op.rob_slot), "DOP_INSTALL");
        if (op.merge) free_wbuf(int'(op.port), int'(op.wbuf_idx), "DOP_INSTALL");
      end
      DOP_WRITE_PORT, DOP_RELEASE: free_wbuf(int'(op.port), int'(op.wbuf_idx), op.kind.name());
      DOP_COPY_WRITE: begin
        free_wbuf(int'(op.port), int'(op.wbuf_idx), "DOP_COPY_WRITE");
        wts[op.wr_trk].data_in = 1'b1;
      end
      DOP_VICTIM: wts[op.wr_trk].data_in = 1'b1;
      default: ;
    endcase
  endtask

  // TEST HELPERS
  task automatic tick(int n);
    repeat (n) begin
      @(negedge clk);
      #2;
    end
  endtask

  function automatic bit quiet();
    if (pending.size() != 0 || snp_pending.size() != 0) return 0;
    for (int p = 0; p < NumPorts; p++) if (port_q[p].size() != 0 || port_rq[p].size() != 0) return 0;
    for (int b = 0; b < NumBanks; b++) begin
      if (snp_q[b].size() != 0 || dq[b].size() != 0 || install_q[b].size() != 0) return 0;
      for (int i = 0; i < RdTrkPerBank; i++) if (rts[b][i].busy) return 0;
    end
    for (int i = 0; i < NumWrTrk; i++) if (wts[i].busy) return 0;
    return 1;
  endfunction

  task automatic wait_quiet(int limit, string what);
    int start = cycle;
    while (!quiet() && cycle - start < limit) tick(1);
    if (!quiet()) begin
      err($sformatf(
          "%s: not drained after %0d cycles (%0d ops and %0d snoops undecided)",
          what,
          limit,
          pending.size(),
          snp_pending.size()
          ));
      foreach (pending[i]) begin
        if (i < 4)
          $display(
              "  undecided op %0d %s %s port %0d entry %0d",
              pending[i],
              ops[pending[i]].op.kind.name(),
              hex(
                  ops[pending[i]].op.line
              ),
              ops[pending[i]].op.port,
              ops[pending[i]].entry
          );
      end
    end
  endtask

  task automatic wait_decided(int id, int limit);
    int start = cycle;
    while (!ops[id].decided && cycle - start < limit) tick(1);
    if (!ops[id].decided)
      err($sformatf(
          "op %0d %s %s not decided within %0d cycles", id, ops[id].op.kind.name(), hex(ops[id].op.line), limit));
  endtask

  task automatic wait_answered(int sid, int limit);
    int start = cycle;
    while (!snoops[sid].answered && cycle - start < limit) tick(1);
    if (!snoops[sid].answered)
      err($sformatf("snoop %0d of %s not answered within %0d cycles", sid, hex(snoops[sid].op.line), limit));
  endtask

  function automatic line_state_e state_of(line_addr_t line);
    int b = int'(bank_of(line));
    int way = find_way(b, line);
    return (way >= 0) ? cache_state[b][set_of(line)][way] : LINE_I;
  endfunction

  // Brings lines into the cache in M (full ownership write, GO-M), E or S (read, GO-E or GO-S).
  task automatic establish(line_addr_t lines[$], line_state_e states[$]);
    int start = cycle;
    bit done;
    foreach (lines[i]) begin
      go_override[lines[i]] = (states[i] == LINE_M) ? GO_M : (states[i] == LINE_E) ? GO_E : GO_S;
      if (states[i] == LINE_M) void'(push_op(i % NumPorts, LOP_WR_OWN, lines[i], 1'b1, 0));
      else void'(push_op(i % NumPorts, LOP_READ, lines[i], 1'b0, 0));
    end
    do begin
      tick(1);
      done = 1'b1;
      foreach (lines[i]) if (state_of(lines[i]) != states[i]) done = 1'b0;
    end while (!done && cycle - start < 4000);
    if (!done) err("setup: lines did not reach their states");
    foreach (lines[i]) go_override.delete(lines[i]);
  endtask

  task automatic release_line(line_addr_t line, int go_delay, int data_delay);
    int b = int'(bank_of(line));
    int idx = rt_busy_line(b, line);
    hold_line.delete(line);
    if (idx < 0) begin
      err($sformatf("testbench: no read tracker holds %s", hex(line)));
      return;
    end
    if (go_delay >= 0 && rts[b][idx].go_at < 0) rts[b][idx].go_at = cycle + go_delay;
    if (data_delay >= 0 && rts[b][idx].data_at < 0) rts[b][idx].data_at = cycle + data_delay;
  endtask

  task automatic report();
    if (errors == 0 && event_errors == 0) $display("PASS %s", test_name);
    else if (errors == 0) $display("FAIL %s: %s (%0d event errors)", test_name, first_event_error, event_errors);
    else $display("FAIL %s: %s (%0d errors, %0d event errors)", test_name, first_error, errors, event_errors);
    $finish;
  endtask

  task automatic finish_test();
    wait_quiet(30000, "end of test");
    tick(8);
    for (int b = 0; b < NumBanks; b++) begin
      if (!maint.trackers_idle[b]) err($sformatf("bank %0d: trackers_idle low with no tracker busy", b));
      if (seen_evictions[b] != exp_evictions[b])
        err_event($sformatf(
                  "bank %0d: %0d eviction events, the model counts %0d", b, seen_evictions[b], exp_evictions[b]));
      if (seen_lookups[b] != exp_lookups[b])
        err_event($sformatf("bank %0d: %0d lookup events for %0d first lookups", b, seen_lookups[b], exp_lookups[b]));
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < RobDepth; k++)
      if (rob_used[p][k]) err($sformatf("port %0d: reorder slot %0d never answered", p, k));
      for (int k = 0; k < WbufDepth; k++)
      if (wbuf_used[p][k]) err($sformatf("port %0d: write-buffer line %0d never released", p, k));
    end
    $display("INFO %s: %0d ops, %0d snoops", test_name, num_ops, num_snoops);
    foreach (covered[what]) $display("INFO covered %s: %0d", what, covered[what]);
    for (int b = 0; b < NumBanks; b++)
      $display(
          "INFO bank %0d: lookup events %0d for %0d ops, eviction events %0d, model %0d, peak held %0d",
          b,
          seen_lookups[b],
          exp_lookups[b],
          seen_evictions[b],
          exp_evictions[b],
          held_max[b]
      );
    report();
  endtask

  // RESET AND RECOVERY SWEEP
  task automatic init_models();
    errors = 0;
    event_errors = 0;
    first_error = "";
    first_event_error = "";
    num_ops = 0;
    num_snoops = 0;
    trigger_id = -1;
    trigger_snoop = -1;
    trigger_wt = 0;
    trigger_offset = 0;
    trigger_cycle = -1;
    split_lanes = 1'b0;
    running = 1'b0;
    sweeping = 1'b1;
    link_active = 1'b0;
    rt_hold = 1'b0;
    alloc_hold_from = -1;
    alloc_hold_to = -2;
    hold_trigger_id = -1;
    hold_lead = 0;
    hold_len = 0;
    go_lat_min = 8;
    go_lat_max = 60;
    go_err_pct = 0;
    go_i_pct = 0;
    wt_prefer = -1;
    wt_exp_idx = -1;
    refill_hold = 1'b0;
    held_drop_now = 1'b0;
    wt_issue_now = -1;
    wt_commit_now = -1;
    for (int b = 0; b < NumBanks; b++) go_now[b] = '{-1, -1};
    link_active_last = 1'b0;
    wt_allocs_now = 0;
    wt_allocs_max = 0;
    slots_out = 0;
    weak_busy = 0;
    weak_busy_max = 0;
    weak_grant_now = -1;
    weak_rr = 0;
    weak_grant_hold = 1'b0;
    weak_recall_now = 1'b0;
    weak_recall_next = 1'b0;
    recall_cycle = -1;
    wt_life_max = 0;
    flushing = 1'b0;
    flush_evictions = 0;
    flush_agains = 0;
    wt_issue_max = 16;
    wt_pull_max = 40;
    dq_delay_max = 4;
    ctrl = '0;
    ctrl.alloc_enable = 1'b1;
    ctrl.rd_shared = 1'b0;
    ctrl.clean_policy = CLEAN_SILENT;
    ctrl.snoop_data_bound = 8'd4;
    ctrl.timeout_tick = '0;
    ctrl.weak_write_cap = (WrTrkW + 1)'(32);
    ctrl.ordered_mask = '0;
    for (int r = 0; r < NumRows; r++) row_hits[r] = 0;
    for (int p = 0; p < NumPorts; p++) begin
      rob_next[p] = 0;
      for (int k = 0; k < RobDepth; k++) rob_used[p][k] = 1'b0;
      for (int k = 0; k < WbufDepth; k++) begin
        wbuf_used[p][k] = 1'b0;
        release_owed[p][k] = 1'b0;
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      rt_limit[b] = RdTrkPerBank;
      rt_free_now[b] = -1;
      rt_match_v[b] = 1'b0;
      rt_match_i[b] = 0;
      wt_match_v[b] = 1'b0;
      wt_match_i[b] = 0;
      credit_next[b] = 1'b0;
      sweep_set[b] = 0;
      flush_set[b] = 0;
      flush_busy[b] = 1'b0;
      w_reg[b] = -1;
      v_reg[b] = -1;
      refill_w_now[b] = -1;
      refill_v_now[b] = -1;
      refill_hold_victim[b] = 1'b0;
      claims[b] = 0;
      returns[b] = 0;
      slot_reg[b] = 1'b0;
      slot_since[b] = -1;
      bank_slots[b] = 0;
      slot_s3_return[b] = 1'b0;
      for (int k = 0; k < 8; k++) begin
        claim_at[b][k] = -1;
        claim_weak_at[b][k] = 1'b0;
      end
      exp_evictions[b] = 0;
      evict_now[b] = 0;
      evict_late[b] = 1'b0;
      early_drops[b] = 0;
      seen_evictions[b] = 0;
      exp_lookups[b] = 0;
      seen_lookups[b] = 0;
      held_now[b] = 0;
      held_max[b] = 0;
      for (int k = 0; k < 4; k++) s0_id[b][k] = -1;
      for (int s = 0; s < SetsPerBank; s++) begin
        for (int w = 0; w < NumWays; w++) begin
          cache_state[b][s][w] = LINE_I;
          cache_line[b][s][w]  = '0;
        end
      end
      for (int i = 0; i < RdTrkPerBank; i++) begin
        rts[b][i].busy = 1'b0;
        rts[b][i].go = 1'b0;
        rts[b][i].data = 1'b0;
        rts[b][i].queued = 1'b0;
        rts[b][i].alloc = '0;
        rts[b][i].go_at = -1;
        rts[b][i].data_at = -1;
        rts[b][i].install_cycle = -1;
        rts[b][i].retire_cycle = -1;
      end
    end
    for (int i = 0; i < NumWrTrk; i++) begin
      wts[i].busy = 1'b0;
      wts[i].retiring = 1'b0;
      wts[i].alloc = '0;
      wts[i].hold = 1'b0;
      wts[i].retire_at = -1;
      wts[i].retired_cycle = -1;
      wts[i].last_retire = -1;
      wts[i].stage = WT_GONE;
      wt_held[i] = 1'b0;
      held_since[i] = -1;
    end
  endtask

  // MAIN LOOP
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng   = seed * 32'h9E3779B1 ^ 32'h2545F491;
    if (rng == 0) rng = 1;
    max_cycles = 200000;
    cycle = 0;
    init_models();
    rst_n = 1'b0;
    drive();
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    running = 1'b1;
    fork
      forever begin
        drive();
        @(negedge clk);
        step();
        @(posedge clk);
        #1 cycle++;
      end
    join_none
  end

  `include "tb_iny_tag_tests.svh"

endmodule
