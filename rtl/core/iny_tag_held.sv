// Write-tracker entries and the weak slot that one tag bank holds ahead of use.
module iny_tag_held
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // refills and link abort from the write-tracker unit
    input logic    refill_write,
    input logic    refill_victim,
    input wr_trk_t refill_idx,
    input logic    held_drop,

    // registers
    output logic    write_valid,
    output logic    write_want,
    output logic    write_back,   // the unclaimed write entry goes back, through the return port
    output wr_trk_t write_idx,
    output logic    victim_valid,
    output wr_trk_t victim_idx,
    output logic    slot_valid,
    output logic    slot_usable,  // the slot may be claimed this cycle

    // S0 claim and S3 use
    input logic claim_write,  // S0 issues an op with the write entry
    input logic write_waiting,  // a write that needs the entry waits at a lane head or in the replay buffer
    input logic return_s3,  // S3 gives a claimed entry back this cycle
    input logic claim_slot,  // and the weak slot
    input logic victim_take,  // S3 allocates the victim entry

    // weak slots
    input  logic weak_waiting,    // weak write at a lane head or ready in the replay buffer
    input  logic weak_grant,
    input  logic weak_recall,
    input  logic slot_return_s3,  // S3 gives a claimed slot back unused
    output logic weak_want,
    output logic weak_return
);

  logic recall_pending;
  logic write_next;
  logic [1:0] write_idle;  // cycles the held write entry has had no write waiting
  logic slot_back;
  logic slot_next;

  // ENTRY REGISTERS
  // An entry claimed in S0 leaves the register on the issue edge, so a refill can follow a cycle later. A write
  // entry that no write has wanted for two cycles goes back, so an idle bank holds only its victim entry. The
  // return port takes one entry a cycle, and a claim that S3 gives back goes first.
  assign write_back = write_valid && !claim_write && !return_s3 && (write_idle == 2'd2);
  assign write_next = refill_write || (write_valid && !claim_write && !write_back);

  always_ff @(posedge clk) begin
    if (!rst_n || held_drop) begin
      write_valid  <= 1'b0;
      victim_valid <= 1'b0;
      write_want   <= 1'b0;
      write_idle   <= '0;
    end else begin
      write_want <= write_waiting && !write_next;
      if (write_waiting || !write_valid) write_idle <= '0;
      else if (write_idle != 2'd2) write_idle <= write_idle + 1'b1;
      if (claim_write || write_back) write_valid <= 1'b0;
      if (refill_write) write_valid <= 1'b1;
      if (victim_take) victim_valid <= 1'b0;
      if (refill_victim) victim_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (refill_write) write_idx <= refill_idx;
    if (refill_victim) victim_idx <= refill_idx;
  end

  // WEAK SLOT
  // The unit takes one returned slot per bank and cycle, so a claimed slot that S3 gives back goes first and an
  // unclaimed one waits a cycle. A recall that meets such a return is kept until the slot goes.
  // A slot granted before a cap write is not claimed once the recall is seen, so the new cap holds from then.
  assign slot_usable = slot_valid && !weak_recall && !recall_pending;
  assign slot_back   = slot_valid && !claim_slot && !slot_return_s3 && (weak_recall || recall_pending || !weak_waiting);
  assign weak_return = slot_return_s3 || slot_back;
  assign slot_next   = weak_grant || (slot_valid && !claim_slot && !slot_back);

  always_ff @(posedge clk) begin
    if (!rst_n || held_drop) begin
      slot_valid     <= 1'b0;
      recall_pending <= 1'b0;
      weak_want      <= 1'b0;
    end else begin
      slot_valid     <= slot_next;
      recall_pending <= slot_valid && !claim_slot && !slot_back && (weak_recall || recall_pending);
      weak_want      <= weak_waiting && !slot_next;
    end
  end

endmodule
