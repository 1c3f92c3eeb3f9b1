// Replay buffer properties: every parked op is held in one entry and leaves it once.
module iny_prop_replay
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         pick_valid,
    input logic         pick_take,
    input entry_t       pick_entry,
    input leave_e       leave,
    input logic         leave_replay,
    input entry_t       leave_entry,
    input entry_count_t free_count
);

  localparam int unsigned CountW = $clog2(ReplayDepth + 1);

  logic                   write;
  logic                   release_entry;
  logic                   settle;
  logic [ReplayDepth-1:0] out;  // picked and not yet back at S3
  logic [     CountW-1:0] held_count;

  assign write = (leave == LEAVE_PARK) && !leave_replay;
  assign release_entry = (leave == LEAVE_DONE) && leave_replay;
  assign settle = (leave == LEAVE_PARK) && leave_replay;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out        <= '0;
      held_count <= '0;
    end else begin
      if (pick_take) out[pick_entry] <= 1'b1;
      if (release_entry || settle) out[leave_entry] <= 1'b0;
      held_count <= held_count + CountW'(write) - CountW'(release_entry);
    end
  end

  p_replay_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + 32'(held_count) == ReplayDepth);

  p_replay_pick_once :
  assert property (@(posedge clk) disable iff (!rst_n) pick_take |-> pick_valid && !out[pick_entry]);

  p_replay_leave_picked :
  assert property (@(posedge clk) disable iff (!rst_n) release_entry || settle |-> out[leave_entry]);

  p_replay_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> free_count != '0);

endmodule

bind iny_tag_replay iny_prop_replay u_prop_replay (
    .clk         (clk),
    .rst_n       (rst_n),
    .pick_valid  (pick_valid),
    .pick_take   (pick_take),
    .pick_entry  (pick_op.entry),
    .leave       (leave),
    .leave_replay(leave_op.replay),
    .leave_entry (leave_op.entry),
    .free_count  (free_count)
);
