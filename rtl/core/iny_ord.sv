// Write burst completion counting, done events to the ports and the weak-write fence counts.
module iny_ord
  import iny_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
          iny_ord_if.ord                 ord,
          iny_cmpl_if.ord                cmpl,
          iny_csr_if.unit                csr,
    input logic           [NumPorts-1:0] wr_weak_orphaned
);

  localparam int unsigned HitW = $clog2(NumCmplSrc + 2);
  localparam int unsigned WeakW = 8;

  // COMPLETION REGISTER
  logic [NumCmplSrc-1:0] cmpl_valid_q;
  completion_t cmpl_q[NumCmplSrc];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmpl_valid_q <= '0;
    end else begin
      cmpl_valid_q <= cmpl.valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumCmplSrc; lane++) begin
      cmpl_q[lane] <= cmpl.cmpl[lane];
    end
  end

  // HIT COUNT PER SLOT
  // Several lanes can name one burst in a cycle, so each slot decodes every lane and adds up the
  // match bits. The sums are registered before the counters subtract them.
  localparam int unsigned NumHitSrc = NumCmplSrc + 1;  // completion lanes and the port failure

  logic [HitW-1:0] hits[NumPorts][WrBurstDepth];
  logic [NumPorts-1:0][WrBurstDepth-1:0] error_hit;
  logic [HitW-1:0] hits_q[NumPorts][WrBurstDepth];
  logic [NumPorts-1:0][WrBurstDepth-1:0] error_hit_q;
  logic [HitW-1:0] weak_hits[NumPorts];
  logic [NumHitSrc-1:0] slot_match[NumPorts][WrBurstDepth];
  logic [NumHitSrc-1:0] slot_error[NumPorts][WrBurstDepth];

  // Slot decode
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < WrBurstDepth; s++) begin
        for (int lane = 0; lane < NumCmplSrc; lane++) begin
          slot_match[p][s][lane] = cmpl_valid_q[lane] && (cmpl_q[lane].port == port_t'(p)) &&
              (cmpl_q[lane].burst == burst_t'(s));
          slot_error[p][s][lane] = slot_match[p][s][lane] && cmpl_q[lane].error;
        end
        slot_match[p][s][NumCmplSrc] = ord.fail_valid[p] && (ord.fail_burst[p] == burst_t'(s));
        slot_error[p][s][NumCmplSrc] = slot_match[p][s][NumCmplSrc];
      end
    end
  end

  // Slot sums
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < WrBurstDepth; s++) begin
        hits[p][s] = '0;
        for (int source = 0; source < NumHitSrc; source++) begin
          hits[p][s] = hits[p][s] + HitW'(slot_match[p][s][source]);
        end
        error_hit[p][s] = |slot_error[p][s];
      end
    end
  end

  // Weak-write sums
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      weak_hits[p] = '0;
      for (int lane = 0; lane < NumCmplSrc; lane++) begin
        weak_hits[p] = weak_hits[p] + HitW'(cmpl_valid_q[lane] && (cmpl_q[lane].port == port_t'(p)) &&
            cmpl_q[lane].weak_write);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < WrBurstDepth; s++) begin
          hits_q[p][s] <= '0;
        end
      end
      error_hit_q <= '0;
    end else begin
      hits_q <= hits;
      error_hit_q <= error_hit;
    end
  end

  // BURST COUNTERS
  burst_lines_t remaining[NumPorts][WrBurstDepth];
  burst_lines_t remaining_next[NumPorts][WrBurstDepth];
  logic [NumPorts-1:0][WrBurstDepth-1:0] burst_error;
  logic [NumPorts-1:0][WrBurstDepth-1:0] done_pending;
  logic [NumPorts-1:0][WrBurstDepth-1:0] done_grant;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int s = 0; s < WrBurstDepth; s++) begin
        remaining_next[p][s] = remaining[p][s] - burst_lines_t'(hits_q[p][s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < WrBurstDepth; s++) begin
          remaining[p][s] <= '0;
        end
      end
      burst_error  <= '0;
      done_pending <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int s = 0; s < WrBurstDepth; s++) begin
          if (ord.open_valid[p] && (ord.open_burst[p] == burst_t'(s))) begin
            remaining[p][s]   <= ord.open_lines[p];
            burst_error[p][s] <= 1'b0;
          end else if (hits_q[p][s] != '0) begin
            remaining[p][s] <= remaining_next[p][s];
            if (error_hit_q[p][s]) burst_error[p][s] <= 1'b1;
            if (remaining_next[p][s] == '0) done_pending[p][s] <= 1'b1;
          end
          if (done_grant[p][s]) done_pending[p][s] <= 1'b0;
        end
      end
    end
  end

  // DONE EVENTS
  // The error bit is read one cycle after the last hit, when it holds every error of the burst.
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    burst_t grant_idx;

    iny_rr_arb #(
        .Width(WrBurstDepth)
    ) u_done_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(done_pending[p]),
        .advance(1'b1),
        .grant  (done_grant[p])
    );

    always_comb begin
      grant_idx = '0;
      for (int s = 0; s < WrBurstDepth; s++) begin
        if (done_grant[p][s]) grant_idx = burst_t'(s);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ord.done_valid[p] <= 1'b0;
      end else begin
        ord.done_valid[p] <= (done_pending[p] != '0);
      end
    end

    always_ff @(posedge clk) begin
      ord.done_burst[p] <= grant_idx;
      ord.done_error[p] <= burst_error[p][grant_idx];
    end
  end

  // WEAK WRITE COUNT
  logic [WeakW-1:0] weak_count[NumPorts];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        weak_count[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        weak_count[p] <= weak_count[p] + WeakW'(ord.weak_issue[p]) - WeakW'(weak_hits[p]);
      end
    end
  end

  // An orphaned weak write has already sent its error completion and left the count, so its
  // orphaned flag holds the fence until the late message frees its CQID.
  for (genvar p = 0; p < NumPorts; p++) begin : g_pending
    assign ord.weak_pending[p]  = (weak_count[p] != '0) || wr_weak_orphaned[p];
    assign ord.weak_orphaned[p] = wr_weak_orphaned[p];
  end

  // No control register acts on this unit. The port keeps the unit interfaces uniform.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_csr;
  assign unused_csr = csr.ports_open;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
