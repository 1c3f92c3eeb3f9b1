// Assertions for the shared age tick and the orphan flags of all read trackers.
module iny_mshr_tick_chk
  import iny_pkg::*;
#(
    parameter int unsigned TickW = 24
) (
    input logic clk,
    input logic rst_n,

    input logic [TickW-1:0] timeout_tick,
    input logic             age_tick,

    input logic [NumRdTrk-1:0] busy,
    input logic [NumRdTrk-1:0] orphaned
);

  // Registered twice before it reaches the banks.
  localparam int unsigned SettleCycles = 3;

  logic [TickW-1:0] tick_before;
  logic             period_clean;  // TIMEOUT_TICK unchanged since the last tick
  int               since_tick;
  int               zero_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_before  <= '0;
      period_clean <= 1'b0;
      since_tick   <= 0;
      zero_run     <= 0;
    end else begin
      tick_before <= timeout_tick;
      since_tick  <= age_tick ? 1 : since_tick + 1;
      zero_run    <= (timeout_tick == '0) ? zero_run + 1 : 0;
      if (timeout_tick != tick_before) begin
        period_clean <= 1'b0;
      end else if (age_tick) begin
        period_clean <= 1'b1;
      end
    end
  end

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_tick && period_clean && (timeout_tick == tick_before) |-> since_tick == int'(timeout_tick));

  a_tick_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_clean && (timeout_tick == tick_before) && (timeout_tick != '0) |-> since_tick <= int'(timeout_tick));

  a_no_tick_when_zero :
  assert property (@(posedge clk) disable iff (!rst_n) zero_run >= int'(SettleCycles) |-> !age_tick);

  a_orphaned_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~busy) == '0);

endmodule

bind iny_mshr iny_mshr_tick_chk #(
    .TickW(TickW)
) u_mshr_tick_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .timeout_tick(csr.ctrl.timeout_tick),
    .age_tick    (age_tick_q),
    .busy        (rt.busy),
    .orphaned    (rt.orphaned)
);
