// Replay entries of one tag bank by what they wait for, observation only, handed to the harness.
module iny_perf_replay
  import iny_pkg::*;
  import iny_tag_pkg::*;
  import iny_perf_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input int unsigned                   bank,
    input logic        [ReplayDepth-1:0] valid,
    input logic        [ReplayDepth-1:0] inflight,
    input wait_e                         wait_kind[ReplayDepth],
    input parked_op_t                    parked   [ReplayDepth],

    // S3 parks, new and again
    input leave_e    leave,
    input logic      leave_snoop,
    input lop_kind_e leave_kind,
    input wait_e     leave_wait,
    input wait_e     stored_wait
);

  // parks by the op's S0 class (port kinds, then snoops) and wait
  localparam int unsigned NumParkKinds = 6;
  localparam int unsigned NumWaits = 9;

  longint class_sum   [NumReplayClasses];
  longint park_count  [    NumParkKinds] [NumWaits];
  longint park_at_once[    NumParkKinds] [NumWaits];
  longint held_max;
  bit     was_open;

  initial begin
    for (int c = 0; c < NumReplayClasses; c++) class_sum[c] = 0;
    for (int k = 0; k < NumParkKinds; k++) begin
      for (int w = 0; w < NumWaits; w++) begin
        park_count[k][w]   = 0;
        park_at_once[k][w] = 0;
      end
    end
    held_max = 0;
    was_open = 1'b0;
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    bit open;
    longint held;
    open = rst_n && iny_perf_window();
    if (open) begin
      held = 0;
      for (int e = 0; e < ReplayDepth; e++) begin
        if (valid[e]) begin
          held += 1;
          if (inflight[e]) class_sum[ReplayInflight] += 1;
          else if (!parked[e].snoop && parked[e].kind == LOP_WR_WEAK && wait_kind[e] == WAIT_WT_FREE)
            class_sum[ReplayWeakWait] += 1;
          else class_sum[int'(wait_kind[e])] += 1;
        end
      end
      if (held > held_max) held_max = held;

      // An op stored with no wait left was woken in its own park cycle and replays as soon as S0 takes it.
      if (leave == LEAVE_PARK) begin
        logic [2:0] kind;
        kind = leave_snoop ? 3'(NumParkKinds - 1) : 3'(leave_kind);
        park_count[kind][leave_wait] += 1;
        if (stored_wait == WAIT_NONE) park_at_once[kind][leave_wait] += 1;
      end
    end
    if (was_open && !open) begin
      for (int c = 0; c < NumReplayClasses; c++)
      iny_perf_put("replay_class", int'(bank) * NumReplayClasses + c, class_sum[c]);
      iny_perf_put("replay_max", int'(bank), held_max);
      for (int k = 0; k < NumParkKinds; k++) begin
        for (int w = 0; w < NumWaits; w++) begin
          iny_perf_put("park_count", (int'(bank) * NumParkKinds + k) * NumWaits + w, park_count[k][w]);
          iny_perf_put("park_at_once", (int'(bank) * NumParkKinds + k) * NumWaits + w, park_at_once[k][w]);
        end
      end
    end
    was_open = open;
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind iny_tag_bank iny_perf_replay u_perf_replay (
    .clk        (clk),
    .rst_n      (rst_n),
    .bank       (Bank),
    .valid      (u_replay.valid),
    .inflight   (u_replay.inflight),
    .wait_kind  (u_replay.wait_kind),
    .parked     (u_replay.parked),
    .leave      (u_replay.leave),
    .leave_snoop(u_replay.leave_op.src == SRC_SNOOP),
    .leave_kind (u_replay.leave_op.kind),
    .leave_wait (u_replay.leave_wait),
    .stored_wait(u_replay.new_wait)
);
