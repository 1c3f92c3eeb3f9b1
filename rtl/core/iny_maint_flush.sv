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
    output logic error_event,
    output logic [2:0] status_next  // FLUSH_STATUS after this edge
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
  logic done;
  logic error;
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

  // The next state is visible to the register read, which samples in the APB setup phase.
  flush_state_e state_next;
  logic [1:0] settle_next;
  logic done_next;
  logic error_next;
  logic error_event_next;

  always_comb begin
    state_next = state;
    settle_next = settled ? settle : settle + 1'b1;
    done_next = done;
    error_next = error;
    error_event_next = 1'b0;

    if (state == FLUSH_IDLE) begin
      if (start && !link_active) begin
        done_next = 1'b1;
        error_next = 1'b1;
        error_event_next = 1'b1;
      end else if (start) begin
        state_next  = FLUSH_DRAIN;
        settle_next = '0;
        done_next   = 1'b0;
        error_next  = 1'b0;
      end
    end else if (!link_active || fail) begin
      // On link-down or an orphan nothing more is sent and AXI traffic is released at once.
      state_next = FLUSH_IDLE;
      done_next = 1'b1;
      error_next = 1'b1;
      error_event_next = 1'b1;
    end else begin
      unique case (state)
        FLUSH_DRAIN: begin
          if (settled && all_idle) state_next = FLUSH_SWEEP;
        end
        FLUSH_SWEEP: begin
          if (swept == '1) begin
            state_next  = FLUSH_EVICTS;
            settle_next = '0;
          end
        end
        FLUSH_EVICTS: begin
          if (cache_flushed_start) state_next = FLUSH_GO;
        end
        FLUSH_GO: begin
          if (cache_flushed_done) begin
            state_next = FLUSH_IDLE;
            done_next  = 1'b1;
          end
        end
        default: state_next = FLUSH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FLUSH_IDLE;
      settle <= '0;
      done <= 1'b0;
      error <= 1'b0;
      error_event <= 1'b0;
    end else begin
      state <= state_next;
      settle <= settle_next;
      done <= done_next;
      error <= error_next;
      error_event <= error_event_next;
    end
  end

  assign status_next = {error_next, done_next, state_next != FLUSH_IDLE};

  assign busy = (state != FLUSH_IDLE);
  assign hold = busy;

endmodule
