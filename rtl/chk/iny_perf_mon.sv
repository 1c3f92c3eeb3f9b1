// Read-tracker lifetime and write-tracker occupancy monitor, observation only, printed at the end of simulation.
module iny_perf_mon
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

  typedef struct {
    bit     valid;
    bit     need_data;
    bit     waited;
    bit     req_seen;
    bit     go_seen;
    bit     data_seen;
    bit     install_seen;
    longint present;
    longint issue;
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

  longint                 cycle;
  bit                     lane_holding   [NumBanks] [NumOpLanes];
  longint                 lane_present   [NumBanks] [NumOpLanes];
  longint                 key_present    [ NumKeys];
  longint                 key_issue      [ NumKeys];
  bit                     key_waited     [ NumKeys];
  bit                     alloc_seen     [NumBanks];
  longint                 alloc_cycle    [NumBanks];
  key_t                   alloc_key      [NumBanks];
  bit                     alloc_need_data[NumBanks];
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
  end

  // The monitor state is private to this process and updated in program order, so the events of
  // one cycle are applied in pipeline order: issue, park, allocation, link, install, retire.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    key_t     key;
    tracker_t trk;
    longint   present;
    longint   host_done;

    if (!rst_n) begin
      busy_seen = '0;
      for (int b = 0; b < NumBanks; b++) begin
        alloc_seen[b] = 1'b0;
        for (int l = 0; l < NumOpLanes; l++) lane_holding[b][l] = 1'b0;
      end
      for (int t = 0; t < NumRdTrk; t++) record[t].valid = 1'b0;
    end else begin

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
          end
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
