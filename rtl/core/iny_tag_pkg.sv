// Types shared by the tag bank pipeline, its decision logic and its replay buffer.
package iny_tag_pkg;
  import iny_pkg::*;

  // SIZES
  localparam int unsigned EntryW = $clog2(ReplayDepth);
  localparam int unsigned EntryCountW = $clog2(ReplayDepth + 1);
  localparam int unsigned CreditW = $clog2(DataQueueDepth + 1);
  localparam int unsigned SnoopParkReserve = 2;  // replay entries only snoops may take
  localparam int unsigned InstallSnoopMax = 4;  // snoops a waiting install lets pass
  localparam int unsigned SnoopRunW = $clog2(InstallSnoopMax + 1);
  localparam int unsigned WokenSnoopWait = 8;  // new snoops a ready woken snoop lets pass
  localparam int unsigned WokenWaitW = $clog2(WokenSnoopWait + 1);
  localparam int unsigned StateW = 3;
  localparam int unsigned StateWordW = 64;
  localparam int unsigned PlruLsb = NumWays * StateW;
  localparam int unsigned TagRowW = NumWays * TagW;
  localparam int unsigned HalfSets = (SetsPerBank > 1) ? SetsPerBank / 2 : 1;
  localparam int unsigned HalfSetW = (HalfSets > 1) ? $clog2(HalfSets) : 1;

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [EntryCountW-1:0] entry_count_t;
  typedef logic [CreditW-1:0] credit_t;
  typedef logic [SnoopRunW-1:0] snoop_run_t;
  typedef logic [WokenWaitW-1:0] woken_wait_t;
  typedef logic [StateWordW-1:0] state_word_t;
  typedef logic [TagRowW-1:0] tag_row_t;
  typedef logic [NumWays-1:0] way_vec_t;

  // OPERATIONS IN THE PIPELINE
  typedef enum logic [1:0] {
    SRC_PORT = 2'd0,
    SRC_INSTALL = 2'd1,
    SRC_SNOOP = 2'd2,
    SRC_MAINT = 2'd3
  } op_src_e;

  typedef struct packed {
    op_src_e src;
    logic replay;  // issued from the replay buffer
    entry_t entry;  // replay entry, valid with replay
    logic claim;  // holds the write entry claimed in S0
    wr_trk_t claim_idx;
    logic claim_weak;  // holds a weak slot too
    lop_kind_e kind;  // port op, or the kind behind an install
    line_addr_t line;
    set_t set;
    logic full;
    port_t port;
    rob_slot_t rob_slot;
    wbuf_idx_t wbuf_idx;
    burst_t burst;
    logic inactive;  // fails without a D2H message: accepted before link activation, or marked in replay
    snp_trk_t snp_trk;
    h2d_req_op_e snp_opcode;
    uqid_t snp_uqid;
    rd_trk_t rd_trk;
    way_t way;
    go_state_e go_state;
    logic poison;
    logic orphan;
    logic timeout;
    logic aborted;
    logic no_allocate;
    mop_kind_e mop;
  } bank_op_t;

  // Fields kept while an op sits in the replay buffer.
  typedef struct packed {
    logic snoop;
    lop_kind_e kind;
    line_addr_t line;
    logic full;
    port_t port;
    rob_slot_t rob_slot;
    wbuf_idx_t wbuf_idx;
    burst_t burst;
    snp_trk_t snp_trk;
    h2d_req_op_e snp_opcode;
    uqid_t snp_uqid;
  } parked_op_t;

  // S2 lookup results registered for the S3 decision.
  typedef struct packed {
    logic hit;  // line in S, E or M
    way_t hit_way;
    line_state_e hit_state;
    logic pending;  // line in P
    logic victim_valid;
    way_t victim_way;
    line_state_e victim_state;
    logic flush_valid;  // maintenance flush: some way holds a line
    logic flush_more;
    way_t evict_way;  // line that leaves: flush line, else hit line, else victim
    line_state_e evict_state;
    line_addr_t evict_line;
    way_vec_t m_ways;
    logic rt_match;
    rd_trk_t rt_idx;
    logic wt_match;
    wr_trk_t wt_idx;
    logic wt_dropped;  // matched tracker retired since S1
    logic clf_match;
    clf_trk_t clf_idx;
    logic clf_dropped;
    logic trk_fresh;  // read or CLFlush tracker of the line taken by S3 since S1, index not known
    logic tail_valid;  // older parked op of the line
    entry_t tail_entry;
  } lookup_t;

  // REPLAY WAITS
  typedef enum logic [3:0] {
    WAIT_NONE = 4'd0,  // ready to replay
    WAIT_RT = 4'd1,  // read tracker retires
    WAIT_WT = 4'd2,  // write tracker retires
    WAIT_CLF = 4'd3,  // CLFlush tracker retires
    WAIT_ENTRY = 4'd4,  // older parked op of the line leaves
    WAIT_WT_FREE = 4'd5,  // the bank's victim register is refilled
    WAIT_RT_FREE = 4'd6,  // the bank's next install: any read tracker of the bank retires
    WAIT_CLF_FREE = 4'd7,  // any CLFlush tracker retires
    WAIT_RT_ALLOC = 4'd8  // a read tracker of the bank can be allocated
  } wait_e;

  localparam int unsigned WaitIdxW = (WrTrkW > RdTrkW) ? ((WrTrkW > EntryW) ? WrTrkW : EntryW) :
      ((RdTrkW > EntryW) ? RdTrkW : EntryW);
  typedef logic [WaitIdxW-1:0] wait_idx_t;

  typedef enum logic [1:0] {
    LEAVE_NONE = 2'd0,  // not an op that can park
    LEAVE_DONE = 2'd1,
    LEAVE_PARK = 2'd2
  } leave_e;

  // Install and maintenance fields never park.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic parked_op_t park_of(bank_op_t op);
    parked_op_t parked;
    parked.snoop = (op.src == SRC_SNOOP);
    parked.kind = op.kind;
    parked.line = op.line;
    parked.full = op.full;
    parked.port = op.port;
    parked.rob_slot = op.rob_slot;
    parked.wbuf_idx = op.wbuf_idx;
    parked.burst = op.burst;
    parked.snp_trk = op.snp_trk;
    parked.snp_opcode = op.snp_opcode;
    parked.snp_uqid = op.snp_uqid;
    return parked;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bank_op_t unpark(parked_op_t parked, entry_t entry);
    bank_op_t op;
    op = '0;
    op.src = parked.snoop ? SRC_SNOOP : SRC_PORT;
    op.replay = 1'b1;
    op.entry = entry;
    op.kind = parked.kind;
    op.line = parked.line;
    op.set = set_of(parked.line);
    op.full = parked.full;
    op.port = parked.port;
    op.rob_slot = parked.rob_slot;
    op.wbuf_idx = parked.wbuf_idx;
    op.burst = parked.burst;
    op.snp_trk = parked.snp_trk;
    op.snp_opcode = parked.snp_opcode;
    op.snp_uqid = parked.snp_uqid;
    return op;
  endfunction

  // Ops that claim a write entry in S0, ownership writes included while allocation is off. S3 decides on the CTRL
  // value of its own cycle, so it gives back a claim it does not use, and an ownership write that finds allocation
  // off and holds no claim replays to claim one.
  function automatic logic uncached_write(lop_kind_e kind, logic alloc_enable);
    return (kind == LOP_WR_WEAK) || (kind == LOP_WR_STRONG) || (kind == LOP_WR_OWN && !alloc_enable);
  endfunction

  // PSEUDO-LRU
  // Heap-ordered tree of NumWays-1 nodes. A node bit of 0 sends the victim walk left.
  function automatic plru_t plru_touch_mask(way_t way);
    plru_t mask;
    int unsigned node;
    mask = '0;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      mask[node] = 1'b1;
      node = 2 * node + 1 + int'(way[WayW-1-level]);
    end
    return mask;
  endfunction

  // Every bit on the path points away from the way just used.
  function automatic plru_t plru_touch_bits(way_t way);
    plru_t bits;
    int unsigned node;
    bits = '0;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      bits[node] = !way[WayW-1-level];
      node = 2 * node + 1 + int'(way[WayW-1-level]);
    end
    return bits;
  endfunction

  function automatic line_state_e state_of(state_word_t word, way_t way);
    return line_state_e'(word[way*StateW+:StateW]);
  endfunction

  // TRACKER FLAGS OF THE S3 DECISION
  typedef struct packed {
    logic busy;
    logic go_received;
    logic orphaned;
  } rt_flags_t;

  typedef struct packed {
    logic busy;
    logic is_evict;
    logic is_dirty;
    logic req_issued;
    logic pull_committed;
    logic data_left;
    logic orphaned;
  } wt_flags_t;

endpackage
