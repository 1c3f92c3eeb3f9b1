// Read-tracker lifetime and write-tracker occupancy monitor, observation only, printed at the end of simulation
// and handed to the harness for its measurement window.
module iny_perf_mon
  import iny_pkg::*;
  import iny_tag_pkg::*;
  import iny_perf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read walkers of the ports
    input logic      [NumPorts-1:0] ar_fire,
    input logic      [NumPorts-1:0] walk_pop,
    input logic      [NumPorts-1:0] walk_take,
    input rob_slot_t [NumPorts-1:0] walk_slot,

    // S0 of every bank
    input logic     [NumBanks-1:0] s0_valid,
    input bank_op_t [NumBanks-1:0] s0_op,

    // line operations presented to the bank pipelines
    input logic     [NumBanks-1:0][NumOpLanes-1:0] op_valid,
    input logic     [NumBanks-1:0][NumOpLanes-1:0] op_ready,
    input line_op_t                                op      [NumBanks][NumOpLanes],

    // S3 leave of every bank, as seen by its replay buffer
    input logic     [NumBanks-1:0][$bits(leave_e)-1:0] leave,
    input logic     [NumBanks-1:0][ $bits(wait_e)-1:0] leave_wait,
    input bank_op_t [NumBanks-1:0]                     leave_op,

    // read trackers
    input logic      [NumBanks-1:0] alloc_valid,
    input rd_alloc_t                alloc        [NumBanks],
    input logic      [NumRdTrk-1:0] busy,
    input logic      [NumBanks-1:0] install_valid,
    input logic      [NumBanks-1:0] install_ready,
    input install_t                 install      [NumBanks],
    input logic      [NumBanks-1:0] retire_valid,
    input rd_trk_t                  retire_idx   [NumBanks],

    // write trackers
    input logic [NumWrTrk-1:0] wt_busy,
    input logic [NumWrTrk-1:0] wt_req_issued,

    // link
    input logic                    d2h_req0_valid,
    input logic        [CqidW-1:0] d2h_req0_cqid,
    input logic                    d2h_req1_valid,
    input logic        [CqidW-1:0] d2h_req1_cqid,
    input logic                    d2h_req_ready,
    input logic                    h2d_rsp0_valid,
    input h2d_rsp_op_e             h2d_rsp0_opcode,
    input logic        [CqidW-1:0] h2d_rsp0_cqid,
    input logic                    h2d_rsp1_valid,
    input h2d_rsp_op_e             h2d_rsp1_opcode,
    input logic        [CqidW-1:0] h2d_rsp1_cqid,
    input logic                    h2d_rsp_ready,
    input logic                    h2d_data_valid,
    input logic        [CqidW-1:0] h2d_data_cqid,
    input logic                    h2d_data_ready
);

  localparam int unsigned NumReadKeys = NumPorts * RobDepth;
  localparam int unsigned NumOwnKeys = NumPorts * WbufDepth;
  localparam int unsigned NumKeys = NumReadKeys + NumOwnKeys;
  localparam int unsigned KeyW = $clog2(NumKeys);
  localparam int unsigned TrackerW = $clog2(NumRdTrk);
  localparam int unsigned NumParts = 6;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [TrackerW-1:0] tracker_t;

  typedef enum int unsigned {
    PART_S0,       // presented to S0 until issued
    PART_PIPE,     // issued until allocation, replays included
    PART_REQUEST,  // allocation until D2H Req
    PART_HOST,     // D2H Req until the last of GO and data
    PART_INSTALL,  // last of GO and data until the install is issued
    PART_RETIRE    // install issue until retirement
  } part_e;

  // Parts of a read miss for the harness, counted over trackers that retire inside its window.
  typedef enum int unsigned {
    MISS_WALK,       // AR accept until the walker queues the line for its bank
    MISS_LANE,       // queued until it heads its lane
    MISS_S0,         // heading its lane until issued
    MISS_PIPE,       // issue until allocation, parked time excluded
    MISS_PARK_RT,    // parked for a free read tracker
    MISS_PARK_WT,    // parked for a free write tracker
    MISS_PARK_LINE,  // parked behind a tracker or an older op of its line
    MISS_PARK_SET,   // parked for an install, line or set in P
    MISS_PARK_OTHER,
    MISS_REQUEST,    // allocation until D2H Req
    MISS_HOST,       // D2H Req until the last of GO and data
    MISS_INSTALL,    // last of GO and data until the install is issued
    MISS_RETIRE,     // install issue until retirement
    NumMissParts
  } miss_part_e;

  localparam int unsigned NumParkParts = MISS_PARK_OTHER - MISS_PARK_RT + 1;

  typedef struct {
    bit     valid;
    bit     read;
    bit     need_data;
    bit     waited;
    bit     req_seen;
    bit     go_seen;
    bit     data_seen;
    bit     install_seen;
    longint accept;
    longint push;
    longint present;
    longint issue;
    longint parked[NumParkParts];
    longint alloc;
    longint req;
    longint go;
    longint data;
    longint install;
  } record_t;

  function automatic key_t op_key(lop_kind_e kind, port_t port, rob_slot_t rob_slot,
                                  wbuf_idx_t wbuf_idx);
    if (kind == LOP_READ) return key_t'(int'(port) * RobDepth + int'(rob_slot));
    return key_t'(NumReadKeys + int'(port) * WbufDepth + int'(wbuf_idx));
  endfunction

  function automatic tracker_t cqid_tracker(logic [6+BankW-1:0] cqid);
    return tracker_t'(int'(cqid[6+:BankW]) * RdTrkPerBank + int'(cqid[RdTrkW-1:0]));
  endfunction

  function automatic tracker_t bank_tracker(int bank, rd_trk_t idx);
    return tracker_t'(bank * RdTrkPerBank + int'(idx));
  endfunction

  function automatic int park_part(wait_e kind);
    int part;
    unique case (kind)
      WAIT_RT_ALLOC: part = MISS_PARK_RT;
      WAIT_WT_FREE: part = MISS_PARK_WT;
      WAIT_RT, WAIT_WT, WAIT_CLF, WAIT_ENTRY: part = MISS_PARK_LINE;
      WAIT_RT_FREE: part = MISS_PARK_SET;
      default: part = MISS_PARK_OTHER;
    endcase
    return part - MISS_PARK_RT;
  endfunction

  longint                 cycle;
  bit                     lane_holding   [NumBanks] [NumOpLanes];
  longint                 lane_present   [NumBanks] [NumOpLanes];
  longint                 key_present    [ NumKeys];
  longint                 key_issue      [ NumKeys];
  bit                     key_waited     [ NumKeys];
  longint                 key_accept     [ NumKeys];
  longint                 key_push       [ NumKeys];
  longint                 key_park_cycle [ NumKeys];
  int                     key_park_part  [ NumKeys];
  longint                 key_parked     [ NumKeys] [NumParkParts];
  longint                 walk_accept    [NumPorts];
  longint                 accept_queue   [NumPorts] [$];
  bit                     alloc_seen     [NumBanks];
  longint                 alloc_cycle    [NumBanks];
  key_t                   alloc_key      [NumBanks];
  bit                     alloc_need_data[NumBanks];
  bit                     alloc_read     [NumBanks];
  logic    [NumRdTrk-1:0] busy_seen;
  record_t                record         [NumRdTrk];

  longint                 part_sum       [NumParts];
  longint                 waited_sum;
  longint                 measured;
  longint                 waited_count;
  longint                 incomplete;
  longint                 occupancy_cycles;
  longint                 busy_sum;
  longint                 bound_sum;
  int                     busy_max;
  int                     bound_max;
  int                     busy_now;
  int                     bound_now;

  // harness window
  bit                     window_open;
  bit                     window_was_open;
  longint                 window_cycles;
  longint                 window_miss_sum [NumMissParts];
  longint                 window_misses;
  longint                 window_rt_sum;
  longint                 window_rt_max;
  longint                 window_wt_sum;
  longint                 window_wt_max;
  longint                 window_bound_sum;

  initial begin
    cycle = 0;
    measured = 0;
    waited_count = 0;
    waited_sum = 0;
    incomplete = 0;
    for (int part = 0; part < NumParts; part++) part_sum[part] = 0;
    occupancy_cycles = 0;
    busy_sum = 0;
    bound_sum = 0;
    busy_max = 0;
    bound_max = 0;
    window_was_open = 1'b0;
    window_cycles = 0;
    window_misses = 0;
    window_rt_sum = 0;
    window_rt_max = 0;
    window_wt_sum = 0;
    window_wt_max = 0;
    window_bound_sum = 0;
    for (int part = 0; part < NumMissParts; part++) window_miss_sum[part] = 0;
  end

  function automatic void window_add_miss(tracker_t trk, longint host_done);
    longint parked;
    parked = 0;
    for (int part = 0; part < NumParkParts; part++) begin
      window_miss_sum[MISS_PARK_RT+part] += record[trk].parked[part];
      parked += record[trk].parked[part];
    end
    window_miss_sum[MISS_WALK] += record[trk].push - record[trk].accept;
    window_miss_sum[MISS_LANE] += record[trk].present - record[trk].push;
    window_miss_sum[MISS_S0] += record[trk].issue - record[trk].present;
    window_miss_sum[MISS_PIPE] += record[trk].alloc - record[trk].issue - parked;
    window_miss_sum[MISS_REQUEST] += record[trk].req - record[trk].alloc;
    window_miss_sum[MISS_HOST] += host_done - record[trk].req;
    window_miss_sum[MISS_INSTALL] += record[trk].install - host_done;
    window_miss_sum[MISS_RETIRE] += cycle - record[trk].install;
    window_misses += 1;
  endfunction

  // The monitor state is private to this process and updated in program order, so the events of
  // one cycle are applied in pipeline order: issue, park, allocation, link, install, retire.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    key_t     key;
    tracker_t trk;
    longint   present;
    longint   host_done;

    window_open = rst_n && iny_perf_window();
    if (!rst_n) begin
      busy_seen = '0;
      for (int p = 0; p < NumPorts; p++) accept_queue[p].delete();
      for (int b = 0; b < NumBanks; b++) begin
        alloc_seen[b] = 1'b0;
        for (int l = 0; l < NumOpLanes; l++) lane_holding[b][l] = 1'b0;
      end
      for (int t = 0; t < NumRdTrk; t++) record[t].valid = 1'b0;
    end else begin

      // AR accept and walk into the lane queues. The walker takes the last line of a burst before it pops
      // the next burst, and a burst accepted this cycle is not yet at the head of the AR queue.
      for (int p = 0; p < NumPorts; p++) begin
        if (walk_take[p]) begin
          key = op_key(LOP_READ, port_t'(p), walk_slot[p], '0);
          key_accept[key] = walk_accept[p];
          key_push[key] = cycle;
        end
        if (walk_pop[p] && accept_queue[p].size() != 0) walk_accept[p] = accept_queue[p].pop_front();
        if (ar_fire[p]) accept_queue[p].push_back(cycle);
      end

      // S0 presentation and issue
      for (int b = 0; b < NumBanks; b++) begin
        for (int l = 0; l < NumOpLanes; l++) begin
          present = lane_holding[b][l] ? lane_present[b][l] : cycle;
          lane_holding[b][l] = op_valid[b][l] && !op_ready[b][l];
          lane_present[b][l] = present;
          if (op_valid[b][l] && op_ready[b][l] && (op[b][l].kind == LOP_READ || op[b][l].kind == LOP_WR_OWN)) begin
            key = op_key(op[b][l].kind, op[b][l].port, op[b][l].rob_slot, op[b][l].wbuf_idx);
            key_present[key] = present;
            key_issue[key] = cycle;
            key_waited[key] = 1'b0;
            for (int part = 0; part < NumParkParts; part++) key_parked[key][part] = 0;
            if (op[b][l].kind != LOP_READ) begin
              key_accept[key] = present;
              key_push[key] = present;
            end
          end
        end
      end

      // replays leave the buffer
      for (int b = 0; b < NumBanks; b++) begin
        if (s0_valid[b] && s0_op[b].replay && s0_op[b].src == SRC_PORT &&
            (s0_op[b].kind == LOP_READ || s0_op[b].kind == LOP_WR_OWN)) begin
          key = op_key(s0_op[b].kind, s0_op[b].port, s0_op[b].rob_slot, s0_op[b].wbuf_idx);
          key_parked[key][key_park_part[key]] += cycle - key_park_cycle[key];
        end
      end

      // parks
      for (int b = 0; b < NumBanks; b++) begin
        if (leave_e'(leave[b]) == LEAVE_PARK && leave_op[b].src == SRC_PORT &&
            (leave_op[b].kind == LOP_READ || leave_op[b].kind == LOP_WR_OWN)) begin
          key = op_key(leave_op[b].kind, leave_op[b].port, leave_op[b].rob_slot, leave_op[b].wbuf_idx);
          key_park_cycle[key] = cycle;
          key_park_part[key] = park_part(wait_e'(leave_wait[b]));
        end
      end

      // parks waiting for a free write tracker
      for (int b = 0; b < NumBanks; b++) begin
        if (leave_e'(leave[b]) == LEAVE_PARK && wait_e'(leave_wait[b]) == WAIT_WT_FREE && leave_op[b].src == SRC_PORT &&
            (leave_op[b].kind == LOP_READ || leave_op[b].kind == LOP_WR_OWN)) begin
          key = op_key(leave_op[b].kind, leave_op[b].port, leave_op[b].rob_slot,
                       leave_op[b].wbuf_idx);
          key_waited[key] = 1'b1;
        end
      end

      // Allocation is seen at S3 and its tracker a cycle later, when the busy flag rises.
      for (int b = 0; b < NumBanks; b++) begin
        if (alloc_seen[b]) begin
          for (int i = 0; i < RdTrkPerBank; i++) begin
            trk = bank_tracker(b, rd_trk_t'(i));
            if (busy[trk] && !busy_seen[trk]) begin
              record[trk].valid = 1'b1;
              record[trk].read = alloc_read[b];
              record[trk].accept = key_accept[alloc_key[b]];
              record[trk].push = key_push[alloc_key[b]];
              for (int part = 0; part < NumParkParts; part++)
                record[trk].parked[part] = key_parked[alloc_key[b]][part];
              record[trk].need_data = alloc_need_data[b];
              record[trk].waited = key_waited[alloc_key[b]];
              record[trk].present = key_present[alloc_key[b]];
              record[trk].issue = key_issue[alloc_key[b]];
              record[trk].alloc = alloc_cycle[b];
              record[trk].req_seen = 1'b0;
              record[trk].go_seen = 1'b0;
              record[trk].data_seen = 1'b0;
              record[trk].install_seen = 1'b0;
            end
          end
        end
        alloc_seen[b] = alloc_valid[b];
        if (alloc_valid[b]) begin
          alloc_cycle[b] = cycle;
          alloc_key[b] = op_key(alloc[b].kind, alloc[b].port, alloc[b].rob_slot, alloc[b].wbuf_idx);
          alloc_need_data[b] = (alloc[b].opcode != D2H_RD_OWN_NO_DATA);
          alloc_read[b] = (alloc[b].kind == LOP_READ);
        end
      end
      busy_seen = busy;

      // link messages of read trackers
      if (d2h_req_ready && d2h_req0_valid && int'(d2h_req0_cqid) < CqidWrBase) begin
        trk = cqid_tracker(d2h_req0_cqid[6+BankW-1:0]);
        record[trk].req_seen = 1'b1;
        record[trk].req = cycle;
      end
      if (d2h_req_ready && d2h_req1_valid && int'(d2h_req1_cqid) < CqidWrBase) begin
        trk = cqid_tracker(d2h_req1_cqid[6+BankW-1:0]);
        record[trk].req_seen = 1'b1;
        record[trk].req = cycle;
      end
      if (h2d_rsp_ready && h2d_rsp0_valid && h2d_rsp0_opcode == H2D_GO && int'(h2d_rsp0_cqid) < CqidWrBase) begin
        trk = cqid_tracker(h2d_rsp0_cqid[6+BankW-1:0]);
        if (!record[trk].go_seen) record[trk].go = cycle;
        record[trk].go_seen = 1'b1;
      end
      if (h2d_rsp_ready && h2d_rsp1_valid && h2d_rsp1_opcode == H2D_GO && int'(h2d_rsp1_cqid) < CqidWrBase) begin
        trk = cqid_tracker(h2d_rsp1_cqid[6+BankW-1:0]);
        if (!record[trk].go_seen) record[trk].go = cycle;
        record[trk].go_seen = 1'b1;
      end
      if (h2d_data_valid && h2d_data_ready && int'(h2d_data_cqid) < CqidWrBase) begin
        trk = cqid_tracker(h2d_data_cqid[6+BankW-1:0]);
        if (!record[trk].data_seen) record[trk].data = cycle;
        record[trk].data_seen = 1'b1;
      end

      // install and retirement
      for (int b = 0; b < NumBanks; b++) begin
        if (install_valid[b] && install_ready[b]) begin
          trk = bank_tracker(b, install[b].rd_trk);
          record[trk].install_seen = 1'b1;
          record[trk].install = cycle;
        end
      end

      // Only lifetimes seen whole are measured. Aborted trackers and those allocated before the
      // monitor saw their operation are counted apart.
      for (int b = 0; b < NumBanks; b++) begin
        if (retire_valid[b]) begin
          trk = bank_tracker(b, retire_idx[b]);
          if (record[trk].valid && record[trk].req_seen && record[trk].go_seen && record[trk].install_seen &&
              (record[trk].data_seen || !record[trk].need_data)) begin
            host_done = record[trk].go;
            if (record[trk].need_data && record[trk].data > host_done) host_done = record[trk].data;
            part_sum[PART_S0] += record[trk].issue - record[trk].present;
            part_sum[PART_PIPE] += record[trk].alloc - record[trk].issue;
            part_sum[PART_REQUEST] += record[trk].req - record[trk].alloc;
            part_sum[PART_HOST] += host_done - record[trk].req;
            part_sum[PART_INSTALL] += record[trk].install - host_done;
            part_sum[PART_RETIRE] += cycle - record[trk].install;
            measured += 1;
            if (record[trk].waited) begin
              waited_count += 1;
              waited_sum += record[trk].alloc - record[trk].present;
            end
            if (window_open && record[trk].read) window_add_miss(trk, host_done);
          end else begin
            incomplete += 1;
          end
          record[trk].valid = 1'b0;
        end
      end
    end

    cycle += 1;
  end
  /* verilator lint_on BLKSEQ */

  // WRITE-TRACKER OCCUPANCY
  // Sampled every cycle out of reset. A tracker holds a write CQID from issue to retirement.

  assign busy_now  = $countones(wt_busy);
  assign bound_now = $countones(wt_busy & wt_req_issued);

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit open;
    longint read_busy;
    open = rst_n && iny_perf_window();
    if (open) begin
      read_busy = longint'($countones(busy));
      window_cycles += 1;
      window_rt_sum += read_busy;
      if (read_busy > window_rt_max) window_rt_max = read_busy;
      window_wt_sum += longint'(busy_now);
      window_bound_sum += longint'(bound_now);
      if (longint'(busy_now) > window_wt_max) window_wt_max = longint'(busy_now);
    end
    if (window_was_open && !open) begin
      iny_perf_put("rt_cycles", 0, window_cycles);
      iny_perf_put("rt_busy_sum", 0, window_rt_sum);
      iny_perf_put("rt_busy_max", 0, window_rt_max);
      iny_perf_put("wt_busy_sum", 0, window_wt_sum);
      iny_perf_put("wt_busy_max", 0, window_wt_max);
      iny_perf_put("wt_bound_sum", 0, window_bound_sum);
      iny_perf_put("miss_count", 0, window_misses);
      for (int part = 0; part < NumMissParts; part++) iny_perf_put("miss_part", part, window_miss_sum[part]);
    end
    window_was_open = open;
    if (rst_n) begin
      occupancy_cycles += 1;
      busy_sum += longint'(busy_now);
      bound_sum += longint'(bound_now);
      if (busy_now > busy_max) busy_max = busy_now;
      if (bound_now > bound_max) bound_max = bound_now;
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic real mean(longint sum, longint count);
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  final begin
    longint total;
    total = 0;
    for (int part = 0; part < NumParts; part++) total += part_sum[part];
    $write("perf read-tracker lifetime: S0 %0.1f, issue to allocation %0.1f, ", mean(
           part_sum[PART_S0], measured), mean(part_sum[PART_PIPE], measured));
    $write("allocation to D2H Req %0.1f, host %0.1f, ", mean(part_sum[PART_REQUEST], measured),
           mean(part_sum[PART_HOST], measured));
    $write(
        "GO and data to install %0.1f, install to retire %0.1f, total %0.1f cycles mean over %0d trackers, ",
        mean(part_sum[PART_INSTALL], measured), mean(part_sum[PART_RETIRE], measured), mean(
        total, measured), measured);
    $display("%0d not seen whole, %0d waited for a write tracker (%0.1f cycles to allocation)",
             incomplete, waited_count, mean(waited_sum, waited_count));
    $display("perf write-tracker occupancy: trackers mean %0.1f max %0d of %0d, CQIDs mean %0.1f max %0d of %0d",
             mean(busy_sum, occupancy_cycles), busy_max, NumWrTrk, mean(bound_sum, occupancy_cycles), bound_max,
             NumWrCqid);
  end

endmodule

// The tag-bank signals are reached by name, one line per bank.
bind iny_dcoh iny_perf_mon u_perf_mon (
    .clk(clk),
    .rst_n(rst_n),
    .ar_fire({
      s3_axi_arvalid && s3_axi_arready,
      s2_axi_arvalid && s2_axi_arready,
      s1_axi_arvalid && s1_axi_arready,
      s0_axi_arvalid && s0_axi_arready
    }),
    .walk_pop({
      u_axi_in_3.u_rd.issue_pop,
      u_axi_in_2.u_rd.issue_pop,
      u_axi_in_1.u_rd.issue_pop,
      u_axi_in_0.u_rd.issue_pop
    }),
    .walk_take({
      u_axi_in_3.u_rd.issue_take,
      u_axi_in_2.u_rd.issue_take,
      u_axi_in_1.u_rd.issue_take,
      u_axi_in_0.u_rd.issue_take
    }),
    .walk_slot({
      u_axi_in_3.u_rd.slot_pick,
      u_axi_in_2.u_rd.slot_pick,
      u_axi_in_1.u_rd.slot_pick,
      u_axi_in_0.u_rd.slot_pick
    }),
    .s0_valid({
      u_tag.g_bank[3].u_bank.u_arb.s0_valid,
      u_tag.g_bank[2].u_bank.u_arb.s0_valid,
      u_tag.g_bank[1].u_bank.u_arb.s0_valid,
      u_tag.g_bank[0].u_bank.u_arb.s0_valid
    }),
    .s0_op({
      u_tag.g_bank[3].u_bank.u_arb.s0_op,
      u_tag.g_bank[2].u_bank.u_arb.s0_op,
      u_tag.g_bank[1].u_bank.u_arb.s0_op,
      u_tag.g_bank[0].u_bank.u_arb.s0_op
    }),
    .op_valid(lineop.valid),
    .op_ready(lineop.ready),
    .op(lineop.op),
    .leave({
      u_tag.g_bank[3].u_bank.u_replay.leave,
      u_tag.g_bank[2].u_bank.u_replay.leave,
      u_tag.g_bank[1].u_bank.u_replay.leave,
      u_tag.g_bank[0].u_bank.u_replay.leave
    }),
    .leave_wait({
      u_tag.g_bank[3].u_bank.u_replay.leave_wait,
      u_tag.g_bank[2].u_bank.u_replay.leave_wait,
      u_tag.g_bank[1].u_bank.u_replay.leave_wait,
      u_tag.g_bank[0].u_bank.u_replay.leave_wait
    }),
    .leave_op({
      u_tag.g_bank[3].u_bank.u_replay.leave_op,
      u_tag.g_bank[2].u_bank.u_replay.leave_op,
      u_tag.g_bank[1].u_bank.u_replay.leave_op,
      u_tag.g_bank[0].u_bank.u_replay.leave_op
    }),
    .alloc_valid(rt.alloc_valid),
    .alloc(rt.alloc),
    .busy(rt.busy),
    .install_valid(rt.install_valid),
    .install_ready(rt.install_ready),
    .install(rt.install),
    .retire_valid(rt.retire_valid),
    .retire_idx(rt.retire_idx),
    .wt_busy(wt.busy),
    .wt_req_issued(wt.req_issued),
    .d2h_req0_valid(d2h_req0_valid),
    .d2h_req0_cqid(d2h_req0_cqid),
    .d2h_req1_valid(d2h_req1_valid),
    .d2h_req1_cqid(d2h_req1_cqid),
    .d2h_req_ready(d2h_req_ready),
    .h2d_rsp0_valid(h2d_rsp0_valid),
    .h2d_rsp0_opcode(h2d_rsp0_opcode),
    .h2d_rsp0_cqid(h2d_rsp0_cqid),
    .h2d_rsp1_valid(h2d_rsp1_valid),
    .h2d_rsp1_opcode(h2d_rsp1_opcode),
    .h2d_rsp1_cqid(h2d_rsp1_cqid),
    .h2d_rsp_ready(h2d_rsp_ready),
    .h2d_data_valid(h2d_data_valid),
    .h2d_data_cqid(h2d_data_cqid),
    .h2d_data_ready(h2d_data_ready)
);
