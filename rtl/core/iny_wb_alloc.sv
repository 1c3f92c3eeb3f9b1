// Write-tracker entries allocated ahead into the bank registers, weak slots and the link abort.
module iny_wb_alloc
  import iny_pkg::*;
#(
    parameter int unsigned WeakCountW = WrTrkW + 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            link_active,
    input logic [WrTrkW:0] weak_write_cap,

    // bank registers
    input  logic    [NumBanks-1:0] held_write_valid,
    input  logic    [NumBanks-1:0] held_victim_valid,
    input  logic    [NumBanks-1:0] write_want,
    output logic    [NumBanks-1:0] refill_write,
    output logic    [NumBanks-1:0] refill_victim,
    output wr_trk_t                refill_idx       [NumBanks],
    output logic                   held_drop,

    // S3 allocations and returns
    input logic    [NumBanks-1:0] alloc_valid,
    input wr_trk_t                alloc_idx   [NumBanks],
    input logic    [NumBanks-1:0] alloc_weak,
    input logic    [NumBanks-1:0] return_valid,
    input wr_trk_t                return_idx  [NumBanks],

    // weak slots
    input  logic [NumBanks-1:0] weak_want,
    input  logic [NumBanks-1:0] weak_slot_valid,
    output logic [NumBanks-1:0] weak_grant,
    output logic                weak_recall,
    input  logic [NumBanks-1:0] weak_return,
    input  logic [         1:0] weak_retire,

    // entry state
    input  logic  [  NumWrTrk-1:0] retire,
    output logic  [  NumWrTrk-1:0] alloc_hit,
    output bank_t                  owner    [NumWrTrk],
    output logic  [  NumWrTrk-1:0] held,
    output logic  [  NumWrTrk-1:0] free,
    output logic                   abort,
    output logic  [WeakCountW-1:0] slots_out,
    output logic  [WeakCountW-1:0] weak_busy
);

  localparam int unsigned QuarterTrk = (NumWrTrk + NumBanks - 1) / NumBanks;

  typedef logic [NumWrTrk-1:0] trk_vec_t;
  typedef logic [QuarterTrk-1:0] quarter_vec_t;
  typedef logic [WeakCountW-1:0] weak_count_t;

  // LINK ABORT
  // The abort is taken a cycle after the link state, so no pick in the unit starts at the
  // maintenance unit's state register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort     <= 1'b1;
      held_drop <= 1'b0;
    end else begin
      abort     <= !link_active;
      held_drop <= !link_active && !abort;
    end
  end

  // REFILL
  // Bank b picks from quarter b + turn of the free vector, entries i with i modulo four equal to
  // that quarter, and the turn advances every cycle. The four picks of a cycle are therefore
  // distinct without comparing them, and every bank sees every quarter once in four cycles. The
  // victim register goes first, and the write register is refilled only while a write waits for it.
  bank_t turn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else begin
      turn <= turn + 1'b1;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_refill
    bank_t        quarter;
    quarter_vec_t candidate;
    wr_trk_t      pick;
    logic         any;

    assign quarter = bank_t'(b) + turn;

    always_comb begin
      candidate = '0;
      for (int s = 0; s < QuarterTrk; s++) begin
        if (s * NumBanks + int'(quarter) < NumWrTrk) candidate[s] = free[s*NumBanks+int'(quarter)];
      end
      pick = wr_trk_t'(quarter);
      for (int s = QuarterTrk - 1; s >= 0; s--) begin
        if (candidate[s]) pick = wr_trk_t'(s * NumBanks + int'(quarter));
      end
    end

    assign any = (candidate != '0) && !abort;
    assign refill_victim[b] = any && !held_victim_valid[b];
    assign refill_write[b] = any && !held_write_valid[b] && write_want[b] && !refill_victim[b];
    assign refill_idx[b] = pick;
  end

  // HELD AND FREE
  trk_vec_t refilled;
  trk_vec_t returned;

  always_comb begin
    refilled = '0;
    returned = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (refill_write[b] || refill_victim[b]) refilled[refill_idx[b]] = 1'b1;
      if (return_valid[b]) returned[return_idx[b]] = 1'b1;
    end
    for (int i = 0; i < NumWrTrk; i++) begin
      alloc_hit[i] = alloc_valid[owner[i]] && (alloc_idx[owner[i]] == wr_trk_t'(i));
    end
  end

  // OWNER
  // The bank an entry was refilled into selects the write port of every allocation array for that
  // entry, a register ahead of the allocation.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumWrTrk; i++) owner[i] <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (refill_write[b] || refill_victim[b]) owner[refill_idx[b]] <= bank_t'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      free <= '1;
    end else if (held_drop) begin
      held <= '0;
      free <= free | held | retire;
    end else begin
      held <= (held | refilled) & ~alloc_hit & ~returned;
      free <= (free & ~refilled) | returned | retire;
    end
  end

  // WEAK SLOTS
  // Slots out and weak trackers busy are counted apart. The banks' returns and consumes come straight
  // from their S3 decisions, so they leave slots_out a cycle late, from registers, to keep the decisions
  // off the counter. A consumed slot is then counted in both for that cycle, and a returned one stays out
  // a cycle longer, which only delays a grant.
  logic        [NumBanks-1:0] weak_eligible;
  logic                       weak_room;
  weak_count_t                consumed;
  weak_count_t                returned_slots;
  weak_count_t                slots_back_q;  // returned and consumed in the cycle before
  logic        [    WrTrkW:0] cap_q;

  assign weak_room = (slots_out + weak_busy) < weak_count_t'(weak_write_cap);
  assign weak_eligible = (weak_room && !abort) ? (weak_want & ~weak_slot_valid) : '0;
  assign consumed = weak_count_t'($countones(alloc_valid & alloc_weak));
  assign returned_slots = weak_count_t'($countones(weak_return));

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_weak_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(weak_eligible),
      .advance(1'b1),
      .grant  (weak_grant)
  );

  // A drop clears slots_out, so what the banks gave back in that cycle is not taken off again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_out    <= '0;
      slots_back_q <= '0;
      weak_busy    <= '0;
    end else begin
      slots_back_q <= held_drop ? '0 : returned_slots + consumed;
      if (held_drop) begin
        slots_out <= '0;
      end else begin
        slots_out <= slots_out + weak_count_t'(weak_grant != '0) - slots_back_q;
      end
      weak_busy <= weak_busy + consumed - weak_count_t'(weak_retire[0]) - weak_count_t'(weak_retire[1]);
    end
  end

  // A new cap recalls the unclaimed slots, and the banks ask again under it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q       <= '0;
      weak_recall <= 1'b0;
    end else begin
      cap_q       <= weak_write_cap;
      weak_recall <= (weak_write_cap != cap_q);
    end
  end

endmodule
