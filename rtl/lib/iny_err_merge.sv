// Oldest-first merge of several error sources onto one registered error lane, lowest source on a tie.
module iny_err_merge
  import iny_pkg::*;
#(
    parameter int unsigned Width = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic       [Width-1:0] err_valid,
    input  err_event_t             err_in   [Width],
    output logic       [Width-1:0] err_taken,
    output logic                   out_valid,
    output err_event_t             out_err
);

  // An event waits at most Width - 1 cycles, so the count never saturates.
  localparam int unsigned WaitW = (Width > 1) ? $clog2(Width) : 1;

  typedef logic [WaitW-1:0] wait_t;

  wait_t      wait_q  [Width];  // cycles the held event has waited
  logic       found;
  err_event_t granted;

  // OLDEST EVENT
  // Events are taken in the order they arrived. The oldest wait count is searched from the top, and the
  // lowest source with that count wins.
  always_comb begin
    err_taken = '0;
    found     = 1'b0;
    for (int level = (1 << WaitW) - 1; level >= 0; level--) begin
      for (int src = 0; src < Width; src++) begin
        if (!found && err_valid[src] && (wait_q[src] == wait_t'(level))) begin
          err_taken[src] = 1'b1;
          found          = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int src = 0; src < Width; src++) wait_q[src] <= '0;
    end else begin
      for (int src = 0; src < Width; src++) begin
        wait_q[src] <= (err_valid[src] && !err_taken[src]) ? wait_q[src] + 1'b1 : '0;
      end
    end
  end

  // OUTPUT REGISTER
  always_comb begin
    granted = '0;
    for (int src = 0; src < Width; src++) begin
      if (err_taken[src]) granted = err_in[src];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= (err_taken != '0);
    end
  end

  always_ff @(posedge clk) begin
    out_err <= granted;
  end

endmodule
