// Whole-cache flush sequence: allocation hold, tracker drain, set sweep passes and CacheFlushed.
module iny_maint_flush
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_active,
    input logic start,

    // sweep ops, one lane per bank
    output logic [NumBanks-1:0] op_valid,
    output set_t                op_set  [NumBanks],
    input  logic [NumBanks-1:0] op_ready,
    input  logic [NumBanks-1:0] result,
    input  logic [NumBanks-1:0] again,

    // occupancy
    input logic [NumBanks-1:0] trackers_idle,
    input logic                clf_idle,
    input logic                orphan_present,

    // CacheFlushed
    output logic cache_flushed_start,
    input  logic cache_flushed_done,
    input  logic cache_flushed_timeout,

    // status
    output logic hold,
    output logic busy,
    output logic done,
    output logic error,
    output logic error_event
);

  localparam int unsigned CursorW = SetW + 1;
  localparam int unsigned SettleCycles = 3;  // tracker flags reach the idle summary two cycles late

  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_DRAIN,
    FLUSH_SWEEP,
    FLUSH_EVICTS,
    FLUSH_GO
  } flush_state_e;

  flush_state_e state;
  logic [1:0] settle;
  logic settled;
  logic all_idle;
  logic [NumBanks-1:0] swept;

  assign settled  = (settle == 2'(SettleCycles));
  assign all_idle = (trackers_idle == '1) && clf_idle;

  // SWEEP PASSES
  // Each op evicts at most one line of its set. A bank repeats whole passes over its sets until a
  // pass reports no set with a line left.
  logic [NumBanks-1:0][CursorW-1:0] cursor;
  logic [NumBanks-1:0][1:0] inflight;
  logic [NumBanks-1:0] again_seen;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic pass_end;
    logic issue;

    assign pass_end = cursor[b][SetW] && (inflight[b] == '0);
    assign swept[b] = pass_end && !again_seen[b];
    assign op_valid[b] = (state == FLUSH_SWEEP) && !cursor[b][SetW];
    assign op_set[b] = cursor[b][SetW-1:0];
    assign issue = op_valid[b] && op_ready[b];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cursor[b] <= '0;
        inflight[b] <= '0;
        again_seen[b] <= 1'b0;
      end else if (state != FLUSH_SWEEP) begin
        cursor[b] <= '0;
        inflight[b] <= '0;
        again_seen[b] <= 1'b0;
      end else begin
        inflight[b] <= inflight[b] + 2'(issue) - 2'(result[b]);
        if (pass_end && again_seen[b]) begin
          cursor[b] <= '0;
          again_seen[b] <= 1'b0;
        end else begin
          if (issue) cursor[b] <= cursor[b] + 1'b1;
          if (result[b] && again[b]) again_seen[b] <= 1'b1;
        end
      end
    end
  end

  // SEQUENCE
  // An orphan holds its tracker until a late message that may never come, so the flush gives up as
  // soon as it sees one. It also gives up during the sweep, where evicts waiting for trackers held
  // by orphans would otherwise repeat passes without end.
  logic fail;

  assign fail = orphan_present || cache_flushed_timeout;
  assign cache_flushed_start = (state == FLUSH_EVICTS) && settled && all_idle && link_active && !fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLUSH_IDLE;
      settle <= '0;
      done <= 1'b0;
      error <= 1'b0;
      error_event <= 1'b0;
    end else begin
      error_event <= 1'b0;
      if (!settled) settle <= settle + 1'b1;

      if (state == FLUSH_IDLE) begin
        if (start && !link_active) begin
          done <= 1'b1;
          error <= 1'b1;
          error_event <= 1'b1;
        end else if (start) begin
          state  <= FLUSH_DRAIN;
          settle <= '0;
          done   <= 1'b0;
          error  <= 1'b0;
        end
      end else if (!link_active || fail) begin
        // On link-down or an orphan nothing more is sent and AXI traffic is released at once.
        state <= FLUSH_IDLE;
        done <= 1'b1;
        error <= 1'b1;
        error_event <= 1'b1;
      end else begin
        unique case (state)
          FLUSH_DRAIN: begin
            if (settled && all_idle) state <= FLUSH_SWEEP;
          end
          FLUSH_SWEEP: begin
            if (swept == '1) begin
              state  <= FLUSH_EVICTS;
              settle <= '0;
            end
          end
          FLUSH_EVICTS: begin
            if (cache_flushed_start) state <= FLUSH_GO;
          end
          FLUSH_GO: begin
            if (cache_flushed_done) begin
              state <= FLUSH_IDLE;
              done  <= 1'b1;
            end
          end
          default: state <= FLUSH_IDLE;
        endcase
      end
    end
  end

  assign busy = (state != FLUSH_IDLE);
  assign hold = busy;

endmodule
