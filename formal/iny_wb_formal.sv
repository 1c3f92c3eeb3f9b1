// Proof harness for the write trackers: host, bank and data-bank environment with Bogus and CQID history.
module iny_wb_formal
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bank lanes
    input logic [NumBanks-1:0] claim,  // S0 issues a write with the write register
    input logic [NumBanks-1:0] claim_weak,  // and with the weak slot
    input logic [NumBanks-1:0] take_claim,  // S3 allocates the claimed entry
    input logic [NumBanks-1:0] return_claim,  // S3 gives the claimed entry back
    input logic [NumBanks-1:0] take_victim,  // S3 allocates the victim register
    input logic [NumBanks-1:0] want_weak,
    input logic [NumBanks-1:0] want_write,  // a write waits for the write register
    input logic [NumBanks-1:0] return_slot,  // the unclaimed slot goes back
    input wr_alloc_t alloc[NumBanks],
    input logic [NumBanks-1:0] snoop_valid,
    input wr_trk_t snoop_idx[NumBanks],
    input uqid_t snoop_uqid[NumBanks],

    // data bank
    input logic    buf_valid,
    input wr_trk_t buf_idx,
    input logic    buf_poison,

    // host
    input logic        [1:0] rsp_valid,
    input wr_cqid_t          rsp_cqid    [2],
    input h2d_rsp_op_e       rsp_opcode  [2],
    input go_state_e         rsp_go_state[2],
    input uqid_t             rsp_uqid    [2],
    input logic              req_ready,
    input logic              data_ready,
    input logic              data_sent,  // the staged pull data transfers at the port

    // registers
    input logic [WrTrkW:0] weak_write_cap,
    input logic [     2:0] timeout_tick
);

  localparam int unsigned PullSlots = 8;  // pull UQIDs 0..7, snoop UQIDs 8..15
  localparam int unsigned SlotW = $clog2(PullSlots);

  typedef logic [NumWrTrk-1:0] trk_vec_t;
  typedef logic [NumWrCqid-1:0] cqid_vec_t;

  // UNIT UNDER PROOF
  iny_wt_if wt ();
  iny_h2d_wt_if h2d_wt ();
  iny_linebuf_if #(.IdxW(WrTrkW)) wtbuf ();
  iny_d2h_if d2h ();
  iny_cmpl_if cmpl ();
  iny_csr_if csr ();
  iny_event_if events ();
  logic [NumPorts-1:0] weak_orphaned;

  iny_wb u_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .wt           (wt.wb),
      .h2d_wt       (h2d_wt.wb),
      .wtbuf        (wtbuf.buffer),
      .d2h          (d2h.wb),
      .cmpl         (cmpl.source),
      .csr          (csr.unit),
      .events       (events.source),
      .weak_orphaned(weak_orphaned)
  );

  // BANK REGISTERS
  // Each bank holds a write and a victim register, one weak slot and one claimed write between S0
  // and S3.
  logic    [NumBanks-1:0] write_valid;
  wr_trk_t                write_idx    [NumBanks];
  logic    [NumBanks-1:0] victim_valid;
  wr_trk_t                victim_idx   [NumBanks];
  logic    [NumBanks-1:0] slot_valid;
  logic    [NumBanks-1:0] want_q;
  logic    [NumBanks-1:0] want_write_q;
  logic    [NumBanks-1:0] claim_valid;
  logic    [NumBanks-1:0] claim_slot;
  wr_trk_t                claim_idx    [NumBanks];
  logic    [NumBanks-1:0] claim_fire;
  logic    [NumBanks-1:0] alloc_claim;
  logic    [NumBanks-1:0] alloc_victim;
  logic    [NumBanks-1:0] give_back;
  logic    [NumBanks-1:0] slot_back;
  logic    [NumBanks-1:0] alloc_valid;
  wr_trk_t                alloc_idx    [NumBanks];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      claim_fire[b] = claim[b] && write_valid[b] && !claim_valid[b] && (!claim_weak[b] || slot_valid[b]);
      alloc_claim[b] = take_claim[b] && claim_valid[b];
      alloc_victim[b] = take_victim[b] && victim_valid[b] && !alloc_claim[b];
      give_back[b] = return_claim[b] && claim_valid[b] && !alloc_claim[b];
      slot_back[b] = return_slot[b] && slot_valid[b] && !claim_fire[b] && !(give_back[b] && claim_slot[b]);
      alloc_valid[b] = alloc_claim[b] || alloc_victim[b];
      alloc_idx[b] = alloc_claim[b] ? claim_idx[b] : victim_idx[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid  <= '0;
      victim_valid <= '0;
      slot_valid   <= '0;
      want_q       <= '0;
      want_write_q <= '0;
      claim_valid  <= '0;
    end else begin
      want_q <= want_weak;
      want_write_q <= want_write;
      for (int b = 0; b < NumBanks; b++) begin
        if (claim_fire[b]) write_valid[b] <= 1'b0;
        if (alloc_victim[b]) victim_valid[b] <= 1'b0;
        if (alloc_claim[b] || give_back[b]) claim_valid[b] <= 1'b0;
        if ((claim_fire[b] && claim_weak[b]) || slot_back[b]) slot_valid[b] <= 1'b0;
        if (claim_fire[b]) claim_valid[b] <= 1'b1;
        if (wt.refill_write[b]) write_valid[b] <= 1'b1;
        if (wt.refill_victim[b]) victim_valid[b] <= 1'b1;
        if (wt.weak_grant[b]) slot_valid[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (claim_fire[b]) begin
        claim_idx[b]  <= write_idx[b];
        claim_slot[b] <= claim_weak[b];
      end
      if (wt.refill_write[b]) write_idx[b] <= wt.refill_idx[b];
      if (wt.refill_victim[b]) victim_idx[b] <= wt.refill_idx[b];
    end
  end

  // DRIVE THE INPUTS
  always_comb begin
    wt.lookup_valid = '0;
    for (int b = 0; b < NumBanks; b++) begin
      wt.lookup_line[b] = '0;
      wt.alloc[b] = alloc[b];
      wt.alloc_idx[b] = alloc_idx[b];
      wt.return_idx[b] = claim_idx[b];
      wt.snoop_idx[b] = snoop_idx[b];
      wt.snoop_uqid[b] = snoop_uqid[b];
      wt.snoop_cancel[b] = wt.is_evict[snoop_idx[b]] && !wt.req_issued[snoop_idx[b]];
      wt.snoop_take_data[b] = wt.is_dirty[snoop_idx[b]] && (wt.snoop_cancel[b] ||
          (!wt.pull_committed[snoop_idx[b]] && !wt.data_left[snoop_idx[b]]));
    end
    wt.held_write_valid = write_valid;
    wt.held_victim_valid = victim_valid;
    wt.alloc_valid = alloc_valid;
    wt.return_valid = give_back;
    wt.weak_want = want_q;
    wt.write_want = want_write_q;
    wt.weak_slot_valid = slot_valid;
    wt.weak_return = slot_back | (give_back & claim_slot);
    wt.snoop_valid = snoop_valid;
  end

  assign h2d_wt.rsp_valid = rsp_valid;
  assign h2d_wt.rsp_cqid  = rsp_cqid;

  // The CQID to entry table of the H2D demultiplexer, filled at request issue.
  wr_trk_t entry_of[NumWrCqid];
  wr_trk_t rsp_idx[2];

  always_ff @(posedge clk) begin
    if (h2d_wt.bind_valid) entry_of[h2d_wt.bind_cqid] <= h2d_wt.bind_idx;
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) rsp_idx[lane] = entry_of[rsp_cqid[lane]];
  end

  assign h2d_wt.rsp_idx = rsp_idx;
  assign h2d_wt.rsp_opcode = rsp_opcode;
  assign h2d_wt.rsp_go_state = rsp_go_state;
  assign h2d_wt.rsp_uqid = rsp_uqid;

  assign wtbuf.valid = buf_valid;
  assign wtbuf.idx = buf_idx;
  assign wtbuf.data = '0;
  assign wtbuf.byte_en = '1;
  assign wtbuf.poison = buf_poison;

  always_comb begin
    d2h.req_ready = '0;
    d2h.req_ready[ReqSrcWb] = req_ready;
  end
  assign d2h.wr_data_ready = data_ready;

  // D2H Data stage
  logic data_staged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_staged <= 1'b0;
    end else if (d2h.wr_data_valid && data_ready) begin
      data_staged <= 1'b1;
    end else if (d2h.wr_data_sent) begin
      data_staged <= 1'b0;
    end
  end

  assign d2h.wr_data_sent = data_staged && data_sent;

  always_comb begin
    csr.ctrl = '0;
    csr.ctrl.weak_write_cap = weak_write_cap;
    csr.ctrl.timeout_tick = 24'(timeout_tick);
    csr.ports_open = 1'b1;
    csr.link_active = 1'b1;
    csr.link_down = 1'b0;
    csr.flush_hold = 1'b0;
  end

  // OBSERVED EVENTS
  logic                    started = 1'b0;  // proof start only, the unit itself is reset
  logic                    live;
  logic     [NumWrTrk-1:0] alloc_hit;
  logic                    req_fire;
  logic                    req_in_range;
  wr_cqid_t                req_cqid;
  logic                    data_fire;
  logic                    data_is_pull;
  logic     [   SlotW-1:0] data_slot;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign live = started && rst_n;
  logic buf_alloc_data;  // the buffer write is for an entry allocated in this cycle with data

  always_comb begin
    alloc_hit = '0;
    buf_alloc_data = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (alloc_valid[b]) alloc_hit[alloc_idx[b]] = 1'b1;
      if (alloc_valid[b] && (alloc_idx[b] == buf_idx) && alloc[b].has_data) buf_alloc_data = 1'b1;
    end
  end

  assign req_fire = d2h.req_valid[ReqSrcWb] && req_ready;
  assign req_in_range = (d2h.req[ReqSrcWb].cqid >= cqid_t'(CqidWrBase)) &&
      (d2h.req[ReqSrcWb].cqid < cqid_t'(CqidWrBase + NumWrCqid));
  assign req_cqid = wr_cqid_t'(d2h.req[ReqSrcWb].cqid - cqid_t'(CqidWrBase));
  assign data_fire = d2h.wr_data_valid && data_ready;
  assign data_is_pull = !d2h.wr_data.uqid[SlotW];
  assign data_slot = d2h.wr_data.uqid[SlotW-1:0];

  // HOST MODEL
  // One entry per write CQID, from its D2H Req to the last H2D Rsp the request allows.
  typedef struct packed {
    logic legal;
    logic pull;
    logic last;
    logic pulled;
    logic ext;
  } host_step_t;

  function automatic host_step_t host_step(d2h_req_op_e op, logic pulled, logic ext,
                                           h2d_rsp_op_e msg, go_state_e go_state);
    host_step_t step;
    logic weak_op;
    step = '0;
    step.pulled = pulled;
    step.ext = ext;
    weak_op = (op == D2H_WO_WR_INV) || (op == D2H_WO_WR_INV_F);
    unique case (op)
      D2H_DIRTY_EVICT, D2H_ITOM_WR: begin
        step.legal = (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL);
        step.pull  = step.legal;
        step.last  = step.legal;
      end
      D2H_CLEAN_EVICT: begin
        step.legal = (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_WRITE_PULL_DROP);
        step.pull  = (msg == H2D_GO_WRITE_PULL);
        step.last  = step.legal;
      end
      D2H_CLEAN_EVICT_NO_DATA: begin
        step.legal = (msg == H2D_GO) && (go_state == GO_I);
        step.last  = step.legal;
      end
      D2H_WR_INV: begin
        if (!pulled) begin
          step.legal  = (msg == H2D_WRITE_PULL) || (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL);
          step.pull = step.legal;
          step.last = (msg != H2D_WRITE_PULL);
          step.pulled = 1'b1;
        end else begin
          step.legal = (msg == H2D_GO) && ((go_state == GO_I) || (go_state == GO_ERR));
          step.last  = step.legal;
        end
      end
      default: begin
        if (weak_op && !pulled) begin
          step.legal = (msg == H2D_FAST_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL) ||
              ((msg == H2D_EXT_CMP) && !ext);
          step.pull = (msg != H2D_EXT_CMP);
          step.pulled = step.pull;
          step.ext = ext || (msg == H2D_EXT_CMP);
          step.last = (msg == H2D_GO_ERR_WRITE_PULL) || ((msg == H2D_FAST_GO_WRITE_PULL) && ext);
        end else if (weak_op) begin
          step.legal = (msg == H2D_EXT_CMP) && !ext;
          step.ext   = 1'b1;
          step.last  = step.legal;
        end
      end
    endcase
    return step;
  endfunction

  cqid_vec_t         host_open;
  d2h_req_op_e       host_op     [NumWrCqid];
  cqid_vec_t         host_pulled;
  cqid_vec_t         host_ext;
  host_step_t        step        [        2];
  logic        [1:0] same_lane;

  always_comb begin
    step[0] = host_step(
      host_op[rsp_cqid[0]],
      host_pulled[rsp_cqid[0]],
      host_ext[rsp_cqid[0]],
      rsp_opcode[0],
      rsp_go_state[0]
    );
    same_lane = {rsp_valid[0] && (rsp_cqid[0] == rsp_cqid[1]), 1'b0};
    if (same_lane[1]) begin
      step[1] = host_step(host_op[rsp_cqid[1]], step[0].pulled, step[0].ext, rsp_opcode[1],
                          rsp_go_state[1]);
    end else begin
      step[1] = host_step(
        host_op[rsp_cqid[1]],
        host_pulled[rsp_cqid[1]],
        host_ext[rsp_cqid[1]],
        rsp_opcode[1],
        rsp_go_state[1]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_open   <= '0;
      host_pulled <= '0;
      host_ext    <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (rsp_valid[lane]) begin
          host_pulled[rsp_cqid[lane]] <= step[lane].pulled;
          host_ext[rsp_cqid[lane]]    <= step[lane].ext;
          if (step[lane].last) host_open[rsp_cqid[lane]] <= 1'b0;
        end
      end
      if (req_fire) begin
        host_open[req_cqid]   <= 1'b1;
        host_pulled[req_cqid] <= 1'b0;
        host_ext[req_cqid]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) host_op[req_cqid] <= d2h.req[ReqSrcWb].opcode;
  end

  // TRACKER HISTORY
  // The line each tracker holds, whether its request has been issued, and whether snoop data for its
  // line has left since then.
  trk_vec_t   hist_busy;
  trk_vec_t   hist_expects;
  trk_vec_t   hist_written;
  trk_vec_t   hist_issued;
  trk_vec_t   hist_left;
  line_addr_t hist_line   [NumWrTrk];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_busy    <= '0;
      hist_written <= '0;
      hist_issued  <= '0;
      hist_left    <= '0;
    end else begin
      hist_busy <= hist_busy & ~wt.retiring;
      if (buf_valid) hist_written[buf_idx] <= 1'b1;
      if (h2d_wt.bind_valid) hist_issued[h2d_wt.bind_idx] <= 1'b1;
      for (int b = 0; b < NumBanks; b++) begin
        if (snoop_valid[b] && wt.snoop_take_data[b] && hist_issued[snoop_idx[b]])
          hist_left[snoop_idx[b]] <= 1'b1;
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (alloc_valid[b]) begin
          hist_busy[alloc_idx[b]]    <= 1'b1;
          hist_written[alloc_idx[b]] <= buf_valid && (buf_idx == alloc_idx[b]);
          hist_issued[alloc_idx[b]]  <= 1'b0;
          hist_left[alloc_idx[b]]    <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (alloc_valid[b]) begin
        hist_line[alloc_idx[b]]    <= alloc[b].line;
        hist_expects[alloc_idx[b]] <= alloc[b].has_data;
      end
    end
  end

  // PULL SLOTS
  // One slot per pull UQID from the pull to its data. The Bogus value owed is the tracker's live history
  // until the tracker retires, and is kept from then on.
  logic    [PullSlots-1:0] slot_busy;
  logic    [PullSlots-1:0] slot_frozen;
  logic    [PullSlots-1:0] slot_left;
  wr_trk_t                 slot_trk     [PullSlots];
  logic                    expect_bogus;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      if (data_fire && data_is_pull) slot_busy[data_slot] <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (rsp_valid[lane] && step[lane].pull) slot_busy[rsp_uqid[lane][SlotW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < PullSlots; s++) begin
      if (!slot_frozen[s] && wt.retiring[slot_trk[s]]) begin
        slot_frozen[s] <= 1'b1;
        slot_left[s]   <= hist_left[slot_trk[s]];
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane] && step[lane].pull) begin
        slot_trk[rsp_uqid[lane][SlotW-1:0]]    <= rsp_idx[lane];
        slot_frozen[rsp_uqid[lane][SlotW-1:0]] <= 1'b0;
      end
    end
  end

  assign expect_bogus = slot_frozen[data_slot] ? slot_left[data_slot] : hist_left[slot_trk[data_slot]];

  // ENVIRONMENT
  always_comb begin
    if (!started) begin
      // Reset, clock and reset
      reset_first : assume (!rst_n);
    end
    if (started) begin
      // Reset and link recovery: the proof runs inside one link-active period
      link_stays_up : assume (rst_n);
    end
  end

  logic [WrTrkW:0] csr_weak_q;
  logic [     2:0] csr_tick_q;

  always_ff @(posedge clk) begin
    csr_weak_q <= weak_write_cap;
    csr_tick_q <= timeout_tick;
  end

  always_comb begin
    if (live) begin
      // Registers: WEAK_WRITE_CAP and TIMEOUT_TICK hold while traffic runs
      csr_stable : assume ((weak_write_cap == csr_weak_q) && (timeout_tick == csr_tick_q));
    end
  end

  always_comb begin
    if (live) begin
      // Resource rules: the buffer is written once per allocation that carries data
      // Write trackers: the banks and data banks name existing entries
      index_range :
      assume ((32'(buf_idx) < NumWrTrk) && (32'(snoop_idx[0]) < NumWrTrk) &&
          (32'(snoop_idx[1]) < NumWrTrk) && (32'(snoop_idx[2]) < NumWrTrk) && (32'(snoop_idx[3]) < NumWrTrk));

      buf_write_owed :
      assume (!buf_valid || buf_alloc_data || (hist_busy[buf_idx] && hist_expects[buf_idx] && !hist_written[buf_idx]));

      // Two-lane channels: lane 1 only with lane 0
      rsp_lane_order : assume (!rsp_valid[1] || rsp_valid[0]);

      rsp_lane1_open : assume (!(rsp_valid[1] && same_lane[1] && step[0].last));
      rsp_uqid_distinct :
      assume (!(rsp_valid[1] && step[0].pull && step[1].pull && (rsp_uqid[0][SlotW-1:0] == rsp_uqid[1][SlotW-1:0])));
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_alloc_env
    always_comb begin
      if (live) begin
        // Flows and D2H requests per line operation: a write tracker carries a write opcode and its data
        alloc_write_opcode :
        assume ((alloc[b].opcode >= D2H_DIRTY_EVICT) && (alloc[b].opcode <= D2H_WO_WR_INV_F));
        alloc_has_data : assume (alloc[b].has_data == (alloc[b].opcode != D2H_CLEAN_EVICT_NO_DATA));

        // Weak writes: a weak write allocates with the slot it claimed, and a victim is an eviction
        alloc_weak_slot :
        assume (!alloc_valid[b] || (alloc[b].weak_write == (alloc_claim[b] && claim_slot[b])));
        alloc_weak_class :
        assume (alloc[b].weak_write == ((alloc[b].opcode == D2H_WO_WR_INV) || (alloc[b].opcode == D2H_WO_WR_INV_F)));
        alloc_victim_evict :
        assume (!alloc_victim[b] || (alloc[b].opcode <= D2H_CLEAN_EVICT_NO_DATA));

        // Where requests meet: at most one tracker per line (lines limited to four values)
        alloc_line_range : assume (alloc[b].line[LineAddrW-1:2] == '0);
      end
    end

    for (genvar i = 0; i < NumWrTrk; i++) begin : g_trk
      always_comb begin
        if (live) begin
          // Where requests meet: at most one tracker per line
          alloc_line_unique :
          assume (!alloc_valid[b] || !hist_busy[i] || (hist_line[i] != alloc[b].line));
        end
      end
    end

    for (genvar c = 0; c < b; c++) begin : g_pair
      always_comb begin
        if (live) begin
          // Where requests meet: a line lives in one bank
          alloc_line_apart :
          assume (!(alloc_valid[b] && alloc_valid[c] && (alloc[b].line == alloc[c].line)));
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_env
    always_comb begin
      if (live) begin
        // Snoops: S3 names a busy tracker that is not retiring
        snoop_names_busy :
        assume (!snoop_valid[b] || (wt.busy[snoop_idx[b]] && !wt.retiring[snoop_idx[b]]));
        snoop_uqid_range : assume (snoop_uqid[b] == uqid_t'(PullSlots + snoop_uqid[b][SlotW-1:0]));
      end
    end

    for (genvar c = 0; c < b; c++) begin : g_other
      always_comb begin
        if (live) begin
          // Snoops: a line lives in one bank
          snoop_one_bank :
          assume (!(snoop_valid[b] && snoop_valid[c] && (snoop_idx[b] == snoop_idx[c])));
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_env
    always_comb begin
      if (live) begin
        // Legal answers: each answer belongs to an open write CQID and is legal at that point
        rsp_open : assume (!rsp_valid[lane] || host_open[rsp_cqid[lane]]);
        rsp_legal : assume (!rsp_valid[lane] || step[lane].legal);
        rsp_uqid_range : assume (rsp_uqid[lane][UqidW-1:SlotW] == '0);
        rsp_uqid_free :
        assume (!rsp_valid[lane] || !step[lane].pull || !slot_busy[rsp_uqid[lane][SlotW-1:0]]);
      end
    end
  end

  // PROPERTIES
`ifdef INY_PROVE_WR_CQID
  always_comb begin
    if (live && req_fire) begin
      wr_cqid_in_range : assert (req_in_range);
      wr_cqid_once : assert (!host_open[req_cqid]);
    end
  end
`endif

`ifdef INY_PROVE_BOGUS
  always_comb begin
    if (live && data_fire && data_is_pull) begin
      pull_data_owed : assert (slot_busy[data_slot]);
      bogus_exact : assert (d2h.wr_data.bogus == expect_bogus);
    end
    if (live && data_fire && !data_is_pull) begin
      snoop_data_not_bogus : assert (!d2h.wr_data.bogus);
    end
  end
`endif

`ifdef INY_COVER
  always_comb begin
    if (live) begin
      cover_bogus_pull : cover (data_fire && data_is_pull && d2h.wr_data.bogus);
      cover_reuse : cover (req_fire && (host_op[req_cqid] == D2H_WR_INV) && host_pulled[req_cqid]);
      cover_alloc_all_banks : cover (alloc_valid == '1);
      cover_weak_given_back : cover ((give_back & claim_slot) != '0);
    end
  end
`endif

endmodule
