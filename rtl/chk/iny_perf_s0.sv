// S0 slot use of every bank and the read side of every port, observation only, handed to the harness.
module iny_perf_s0
  import iny_pkg::*;
  import iny_tag_pkg::*;
  import iny_perf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line operations presented to the banks
    input logic     [NumBanks-1:0][NumOpLanes-1:0] op_valid,
    input logic     [NumBanks-1:0][NumOpLanes-1:0] op_ready,
    input line_op_t                                op      [NumBanks][NumOpLanes],

    // S0 of every bank
    input logic     [NumBanks-1:0]                 s0_valid,
    input bank_op_t [NumBanks-1:0]                 s0_op,
    input logic     [NumBanks-1:0][NumOpLanes-1:0] port_ok,
    input logic     [NumBanks-1:0]                 credit_main,
    input logic     [NumBanks-1:0]                 axi_room,
    input logic     [NumBanks-1:0]                 tag_block,
    input logic     [NumBanks-1:0]                 tag_block_half,
    input logic     [NumBanks-1:0]                 flush_hold,
    input logic     [NumBanks-1:0]                 install_valid,
    input logic     [NumBanks-1:0]                 snoop_valid,
    input logic     [NumBanks-1:0]                 maint_valid,
    input logic     [NumBanks-1:0]                 redo_valid,
    input logic     [NumBanks-1:0]                 replay_ready,

    // read side of every port
    input logic  [NumPorts-1:0]               arvalid,
    input logic  [NumPorts-1:0]               arready,
    input logic  [NumPorts-1:0]               walk_active,
    input logic  [NumPorts-1:0]               walk_offer,
    input logic  [NumPorts-1:0]               walk_take,
    input bank_t [NumPorts-1:0]               walk_bank,
    input logic  [NumPorts-1:0]               slot_any,
    input logic  [NumPorts-1:0][      RobW:0] rob_used,
    input logic  [NumPorts-1:0][RobDepth-1:0] rob_filled,
    input logic  [NumPorts-1:0]               line_free,
    input logic  [NumPorts-1:0]               beat_active,
    input logic  [NumPorts-1:0]               beat_step,
    input logic  [NumPorts-1:0]               beat_filled,
    input logic  [NumPorts-1:0]               id_ready
);

  longint cycles;
  longint slot_count    [NumBanks] [        NumSlots];
  longint read_count    [NumPorts] [  NumReadClasses];
  longint busy_count    [NumPorts] [        NumSlots];
  longint walk_blocked  [NumPorts];
  longint rob_sum       [NumPorts];
  longint rob_full      [NumPorts];
  longint rob_max       [NumPorts];
  longint rob_filled_sum[NumPorts];
  longint lines_returned[NumPorts];
  longint return_count  [NumPorts] [NumReturnClasses];
  bit     was_open;

  // A lane held with no tag-half, credit, room or flush reason waits for what its write needs: room for write
  // waits in the replay buffer, or the bank's write entry and weak slot where those are claimed in S0.
  function automatic slot_e held_slot(int bank);
    logic lane_half;
    logic lane_write;
    lane_half  = 1'b0;
    lane_write = 1'b0;
    for (int l = 0; l < NumOpLanes; l++) begin
      if (op_valid[bank][l]) begin
        if (tag_block[bank] && (op[bank][l].line[BankW] == tag_block_half[bank])) lane_half = 1'b1;
        else lane_write = 1'b1;
      end
    end
    if (op_valid[bank] == '0 && !install_valid[bank] && !snoop_valid[bank] && !maint_valid[bank] &&
        !redo_valid[bank] && !replay_ready[bank])
      return SLOT_IDLE;
    if (!credit_main[bank]) return SLOT_HELD_CREDIT;
    if (op_valid[bank] == '0) return SLOT_HELD_OTHER;
    if (flush_hold[bank]) return SLOT_HELD_FLUSH;
    if (!axi_room[bank]) return SLOT_HELD_REPLAY_ROOM;
    if (lane_half) return SLOT_HELD_TAG_HALF;
    if (lane_write) return SLOT_HELD_WRITE;
    return SLOT_HELD_OTHER;
  endfunction

  // One read lane of a port that could not go: why, and what its bank issued instead.
  function automatic read_class_e lane_class(int bank, int port);
    if (port_ok[bank][2*port]) return READ_BUSY;
    if (tag_block[bank] && (op[bank][2*port].line[BankW] == tag_block_half[bank])) return READ_TAG_HALF;
    if (!credit_main[bank]) return READ_CREDIT;
    if (flush_hold[bank]) return READ_FLUSH;
    return READ_REPLAY_ROOM;
  endfunction

  function automatic void publish();
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSlots; s++) iny_perf_put("s0_slot", b * NumSlots + s, slot_count[b][s]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumReadClasses; c++) iny_perf_put("read_class", p * NumReadClasses + c, read_count[p][c]);
      for (int s = 0; s < NumSlots; s++) iny_perf_put("read_busy", p * NumSlots + s, busy_count[p][s]);
      iny_perf_put("walk_blocked", p, walk_blocked[p]);
      iny_perf_put("rob_sum", p, rob_sum[p]);
      iny_perf_put("rob_full", p, rob_full[p]);
      iny_perf_put("rob_max", p, rob_max[p]);
      iny_perf_put("rob_filled_sum", p, rob_filled_sum[p]);
      iny_perf_put("lines_returned", p, lines_returned[p]);
      for (int c = 0; c < NumReturnClasses; c++)
      iny_perf_put("return_class", p * NumReturnClasses + c, return_count[p][c]);
    end
    iny_perf_put("s0_cycles", 0, cycles);
  endfunction

  initial begin
    cycles   = 0;
    was_open = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < NumSlots; s++) slot_count[b][s] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NumReadClasses; c++) read_count[p][c] = 0;
      for (int s = 0; s < NumSlots; s++) busy_count[p][s] = 0;
      walk_blocked[p] = 0;
      rob_sum[p] = 0;
      rob_full[p] = 0;
      rob_max[p] = 0;
      rob_filled_sum[p] = 0;
      lines_returned[p] = 0;
      for (int c = 0; c < NumReturnClasses; c++) return_count[p][c] = 0;
    end
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit open;
    slot_e slot[NumBanks];
    open = rst_n && iny_perf_window();
    if (open) begin
      cycles += 1;

      // S0 SLOTS
      for (int b = 0; b < NumBanks; b++) begin
        slot[b] = s0_valid[b] ? issued_slot(s0_op[b].src, s0_op[b].replay, s0_op[b].kind) : held_slot(b);
        slot_count[b][slot[b]] += 1;
      end

      // READ SIDE
      // A port whose walker waits on a full lane queue is charged to that lane's bank, otherwise to the lowest
      // bank holding one of its reads.
      for (int p = 0; p < NumPorts; p++) begin
        bit taken;
        bit held;
        int bank;
        read_class_e cls;
        taken = 1'b0;
        held  = 1'b0;
        bank  = 0;
        for (int b = NumBanks - 1; b >= 0; b--) begin
          if (op_valid[b][2*p]) begin
            held = 1'b1;
            bank = b;
          end
          if (op_valid[b][2*p] && op_ready[b][2*p]) taken = 1'b1;
        end
        if (walk_offer[p] && !walk_take[p]) begin
          walk_blocked[p] += 1;
          if (op_valid[walk_bank[p]][2*p]) bank = int'(walk_bank[p]);
        end
        if (taken) cls = READ_TAKEN;
        else if (held) cls = lane_class(bank, p);
        else if (walk_take[p]) cls = READ_LANE_FILL;
        else if (walk_active[p] && !slot_any[p]) cls = READ_ROB_FULL;
        else if (arvalid[p] && !arready[p]) cls = READ_AR_REFUSED;
        else if (arvalid[p]) cls = READ_AR_START;
        else cls = READ_NO_AR;
        read_count[p][cls] += 1;
        if (cls == READ_BUSY) busy_count[p][slot[bank]] += 1;

        rob_sum[p] += longint'(rob_used[p]);
        if (!slot_any[p]) rob_full[p] += 1;
        rob_filled_sum[p] += longint'($countones(rob_filled[p]));
        if (line_free[p]) lines_returned[p] += 1;

        // R SIDE
        if (beat_step[p]) return_count[p][RET_BEAT] += 1;
        else if (beat_active[p] && !beat_filled[p] && id_ready[p]) return_count[p][RET_LINE_OTHERS] += 1;
        else if (beat_active[p] && !beat_filled[p]) return_count[p][RET_LINE] += 1;
        else if (beat_active[p]) return_count[p][RET_OUTPUT] += 1;
        else if (id_ready[p]) return_count[p][RET_START] += 1;
        else if (rob_used[p] != '0) return_count[p][RET_NOT_FILLED] += 1;
        else return_count[p][RET_EMPTY] += 1;
        if (longint'(rob_used[p]) > rob_max[p]) rob_max[p] = longint'(rob_used[p]);
      end
    end
    if (was_open && !open) publish();
    was_open = open;
  end
  /* verilator lint_on BLKSEQ */

endmodule

// The bank and port signals are reached by name, one line per bank or port.
bind iny_dcoh iny_perf_s0 u_perf_s0 (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(lineop.valid),
    .op_ready(lineop.ready),
    .op(lineop.op),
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
    .port_ok({
      u_tag.g_bank[3].u_bank.u_arb.port_ok,
      u_tag.g_bank[2].u_bank.u_arb.port_ok,
      u_tag.g_bank[1].u_bank.u_arb.port_ok,
      u_tag.g_bank[0].u_bank.u_arb.port_ok
    }),
    .credit_main({
      u_tag.g_bank[3].u_bank.u_arb.credit_main,
      u_tag.g_bank[2].u_bank.u_arb.credit_main,
      u_tag.g_bank[1].u_bank.u_arb.credit_main,
      u_tag.g_bank[0].u_bank.u_arb.credit_main
    }),
    .axi_room({
      u_tag.g_bank[3].u_bank.u_arb.axi_room,
      u_tag.g_bank[2].u_bank.u_arb.axi_room,
      u_tag.g_bank[1].u_bank.u_arb.axi_room,
      u_tag.g_bank[0].u_bank.u_arb.axi_room
    }),
    .tag_block({
      u_tag.g_bank[3].u_bank.u_arb.tag_block,
      u_tag.g_bank[2].u_bank.u_arb.tag_block,
      u_tag.g_bank[1].u_bank.u_arb.tag_block,
      u_tag.g_bank[0].u_bank.u_arb.tag_block
    }),
    .tag_block_half({
      u_tag.g_bank[3].u_bank.u_arb.tag_block_half,
      u_tag.g_bank[2].u_bank.u_arb.tag_block_half,
      u_tag.g_bank[1].u_bank.u_arb.tag_block_half,
      u_tag.g_bank[0].u_bank.u_arb.tag_block_half
    }),
    .flush_hold({
      u_tag.g_bank[3].u_bank.u_arb.flush_hold,
      u_tag.g_bank[2].u_bank.u_arb.flush_hold,
      u_tag.g_bank[1].u_bank.u_arb.flush_hold,
      u_tag.g_bank[0].u_bank.u_arb.flush_hold
    }),
    .install_valid({
      u_tag.g_bank[3].u_bank.u_arb.install_valid,
      u_tag.g_bank[2].u_bank.u_arb.install_valid,
      u_tag.g_bank[1].u_bank.u_arb.install_valid,
      u_tag.g_bank[0].u_bank.u_arb.install_valid
    }),
    .snoop_valid({
      u_tag.g_bank[3].u_bank.u_arb.snoop_valid,
      u_tag.g_bank[2].u_bank.u_arb.snoop_valid,
      u_tag.g_bank[1].u_bank.u_arb.snoop_valid,
      u_tag.g_bank[0].u_bank.u_arb.snoop_valid
    }),
    .maint_valid({
      u_tag.g_bank[3].u_bank.u_arb.maint_valid,
      u_tag.g_bank[2].u_bank.u_arb.maint_valid,
      u_tag.g_bank[1].u_bank.u_arb.maint_valid,
      u_tag.g_bank[0].u_bank.u_arb.maint_valid
    }),
    .redo_valid({
      u_tag.g_bank[3].u_bank.u_arb.sweep_redo_valid,
      u_tag.g_bank[2].u_bank.u_arb.sweep_redo_valid,
      u_tag.g_bank[1].u_bank.u_arb.sweep_redo_valid,
      u_tag.g_bank[0].u_bank.u_arb.sweep_redo_valid
    }),
    .replay_ready({
      |u_tag.g_bank[3].u_bank.u_replay.ready,
      |u_tag.g_bank[2].u_bank.u_replay.ready,
      |u_tag.g_bank[1].u_bank.u_replay.ready,
      |u_tag.g_bank[0].u_bank.u_replay.ready
    }),
    .arvalid({s3_axi_arvalid, s2_axi_arvalid, s1_axi_arvalid, s0_axi_arvalid}),
    .arready({s3_axi_arready, s2_axi_arready, s1_axi_arready, s0_axi_arready}),
    .walk_active({
      u_axi_in_3.u_rd.walk_active, u_axi_in_2.u_rd.walk_active, u_axi_in_1.u_rd.walk_active, u_axi_in_0.u_rd.walk_active
    }),
    .walk_offer({u_axi_in_3.read_valid, u_axi_in_2.read_valid, u_axi_in_1.read_valid, u_axi_in_0.read_valid}),
    .walk_take({
      u_axi_in_3.u_rd.issue_take, u_axi_in_2.u_rd.issue_take, u_axi_in_1.u_rd.issue_take, u_axi_in_0.u_rd.issue_take
    }),
    .walk_bank({
      u_axi_in_3.u_lanes.read_bank,
      u_axi_in_2.u_lanes.read_bank,
      u_axi_in_1.u_lanes.read_bank,
      u_axi_in_0.u_lanes.read_bank
    }),
    .slot_any({u_axi_in_3.u_rd.slot_any, u_axi_in_2.u_rd.slot_any, u_axi_in_1.u_rd.slot_any, u_axi_in_0.u_rd.slot_any}),
    .rob_used({u_axi_in_3.u_rd.rob_used, u_axi_in_2.u_rd.rob_used, u_axi_in_1.u_rd.rob_used, u_axi_in_0.u_rd.rob_used}),
    .rob_filled({
      u_axi_in_3.u_rd.rob_filled, u_axi_in_2.u_rd.rob_filled, u_axi_in_1.u_rd.rob_filled, u_axi_in_0.u_rd.rob_filled
    }),
    .line_free({
      u_axi_in_3.u_rd.line_free, u_axi_in_2.u_rd.line_free, u_axi_in_1.u_rd.line_free, u_axi_in_0.u_rd.line_free
    }),
    .beat_active({
      u_axi_in_3.u_rd.beat_active, u_axi_in_2.u_rd.beat_active, u_axi_in_1.u_rd.beat_active, u_axi_in_0.u_rd.beat_active
    }),
    .beat_step({
      u_axi_in_3.u_rd.beat_step, u_axi_in_2.u_rd.beat_step, u_axi_in_1.u_rd.beat_step, u_axi_in_0.u_rd.beat_step
    }),
    .beat_filled({
      u_axi_in_3.u_rd.id_busy[u_axi_in_3.u_rd.cur_id] && u_axi_in_3.u_rd.head_filled[u_axi_in_3.u_rd.cur_id],
      u_axi_in_2.u_rd.id_busy[u_axi_in_2.u_rd.cur_id] && u_axi_in_2.u_rd.head_filled[u_axi_in_2.u_rd.cur_id],
      u_axi_in_1.u_rd.id_busy[u_axi_in_1.u_rd.cur_id] && u_axi_in_1.u_rd.head_filled[u_axi_in_1.u_rd.cur_id],
      u_axi_in_0.u_rd.id_busy[u_axi_in_0.u_rd.cur_id] && u_axi_in_0.u_rd.head_filled[u_axi_in_0.u_rd.cur_id]
    }),
    .id_ready({
      |u_axi_in_3.u_rd.id_ready, |u_axi_in_2.u_rd.id_ready, |u_axi_in_1.u_rd.id_ready, |u_axi_in_0.u_rd.id_ready
    })
);
