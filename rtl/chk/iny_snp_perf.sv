// Snoop response time split into queue, bank and D2H Rsp wait, observation only, printed at the end of simulation.
module iny_snp_perf
  import iny_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          link_active,
    input logic                          accept,
    input snp_trk_t                      accept_idx,
    input logic          [ NumBanks-1:0] op_valid,
    input logic          [ NumBanks-1:0] op_ready,
    input snoop_op_t                     op          [NumBanks],
    input logic          [ NumBanks-1:0] result_valid,
    input snoop_result_t                 result      [NumBanks],
    input logic                          rsp_valid,
    input logic                          rsp_ready,
    input logic          [NumSnpTrk-1:0] rsp_grant,
    input uqid_t                         rsp_uqid
);

  // A response taken this many cycles after its accept is first valid at the port 17 cycles after it, one
  // past the 16-cycle target.
  localparam int unsigned SlowTake = 16;

  typedef enum int unsigned {
    PHASE_QUEUE,   // accept to the bank taking the snoop
    PHASE_BANK,    // bank taking the snoop to its result, parking included
    PHASE_OUTPUT,  // cycles a pending response waits for D2H Rsp
    NumPhases
  } phase_e;

  longint cycle;
  longint accepted_at                                          [NumSnpTrk];
  longint entered_at                                           [NumSnpTrk];
  longint resulted_at                                          [NumSnpTrk];
  longint all_sum                                              [NumPhases];
  longint slow_sum                                             [NumPhases];
  longint all_count;
  longint slow_count;
  longint output_max;
  longint slow_output_max;
  bit     trace;  // +snoop_phases prints one line per response

  initial trace = $test$plusargs("snoop_phases");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // PHASE TIMES
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_count       = 0;
      slow_count      = 0;
      output_max      = 0;
      slow_output_max = 0;
      for (int p = 0; p < NumPhases; p++) begin
        all_sum[p]  = 0;
        slow_sum[p] = 0;
      end
    end else if (link_active) begin
      if (accept) accepted_at[accept_idx] = cycle;
      for (int b = 0; b < NumBanks; b++) begin
        if (op_valid[b] && op_ready[b]) entered_at[op[b].snp_trk] = cycle;
        if (result_valid[b]) resulted_at[result[b].snp_trk] = cycle;
      end
      if (rsp_valid && rsp_ready) begin
        for (int i = 0; i < NumSnpTrk; i++) begin
          if (rsp_grant[i]) begin
            longint queue_time;
            longint bank_time;
            longint output_time;
            queue_time  = entered_at[i] - accepted_at[i];
            bank_time   = resulted_at[i] - entered_at[i];
            output_time = cycle - resulted_at[i] - 1;
            if (trace) begin
              $display("snoop phases: tracker %0d uqid %0d accept %0d bank %0d result %0d taken %0d", i, rsp_uqid,
                       accepted_at[i], entered_at[i], resulted_at[i], cycle);
            end
            all_count++;
            all_sum[PHASE_QUEUE] += queue_time;
            all_sum[PHASE_BANK] += bank_time;
            all_sum[PHASE_OUTPUT] += output_time;
            if (output_time > output_max) output_max = output_time;
            if (cycle - accepted_at[i] >= longint'(SlowTake)) begin
              slow_count++;
              slow_sum[PHASE_QUEUE] += queue_time;
              slow_sum[PHASE_BANK] += bank_time;
              slow_sum[PHASE_OUTPUT] += output_time;
              if (output_time > slow_output_max) slow_output_max = output_time;
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  function automatic real mean(longint sum, longint count);
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  final begin
    $display("perf snoop response: %0d taken, queue %0.1f, bank %0.1f, D2H Rsp wait %0.1f cycles mean (max %0d)",
             all_count, mean(all_sum[PHASE_QUEUE], all_count), mean(all_sum[PHASE_BANK], all_count), mean(
             all_sum[PHASE_OUTPUT], all_count), output_max);
    $display(
        "perf snoop response over 16 cycles: %0d taken, queue %0.1f, bank %0.1f, D2H Rsp wait %0.1f cycles mean (max %0d)",
        slow_count, mean(slow_sum[PHASE_QUEUE], slow_count), mean(slow_sum[PHASE_BANK], slow_count), mean(
        slow_sum[PHASE_OUTPUT], slow_count), slow_output_max);
  end

endmodule

bind iny_snp iny_snp_perf u_snp_perf (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_active (csr.link_active),
    .accept      (accept_legal),
    .accept_idx  (free_idx),
    .op_valid    (snp.op_valid),
    .op_ready    (snp.op_ready),
    .op          (snp.op),
    .result_valid(snp.result_valid),
    .result      (snp.result),
    .rsp_valid   (d2h.rsp_valid),
    .rsp_ready   (d2h.rsp_ready),
    .rsp_grant   (rsp_gnt),
    .rsp_uqid    (d2h.rsp.uqid)
);
