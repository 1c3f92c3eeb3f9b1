// Write-tracker line CAM: the line of every tracker, matched against each bank lookup and read by index.
module iny_wb_cam
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line written at allocation, each entry from the bank that holds it
    input logic       [NumWrTrk-1:0] alloc_hit,
    input bank_t                     owner     [NumWrTrk],
    input line_addr_t                alloc_line[NumBanks],
    input logic       [NumWrTrk-1:0] busy,

    // line reads for the offered request, the retire lanes and the answer lanes, registered
    input  logic             req_rd_valid,
    input  wr_trk_t          req_rd_idx,
    output line_addr_t       req_line,
    input  logic       [1:0] lane_rd_valid,
    input  wr_trk_t          lane_rd_idx    [2],
    output line_addr_t       lane_line      [2],
    input  logic       [1:0] answer_rd_valid,
    input  wr_trk_t          answer_rd_idx  [2],
    output line_addr_t       answer_line    [2],

    // bank lookups, match registered
    input  logic       [NumBanks-1:0] lookup_valid,
    input  line_addr_t                lookup_line [NumBanks],
    output logic       [NumBanks-1:0] match_valid,
    output wr_trk_t                   match_idx   [NumBanks]
);

  // The CAM compares every line each cycle, so the lines are a packed array and stay in flops
  // rather than being taken for a RAM. The readers of a line take it from here as well.
  logic [NumWrTrk-1:0][LineAddrW-1:0] line;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (alloc_hit[i]) line[i] <= alloc_line[owner[i]];
    end
  end

  // READS
  always_ff @(posedge clk) begin
    if (req_rd_valid) req_line <= line[req_rd_idx];
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_rd_valid[lane]) lane_line[lane] <= line[lane_rd_idx[lane]];
      if (answer_rd_valid[lane]) answer_line[lane] <= line[answer_rd_idx[lane]];
    end
  end

  // LOOKUP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        match_valid[b] <= 1'b0;
        for (int i = 0; i < NumWrTrk; i++) begin
          if (lookup_valid[b] && busy[i] && (line[i] == lookup_line[b])) match_valid[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      match_idx[b] <= '0;
      for (int i = 0; i < NumWrTrk; i++) begin
        if (busy[i] && (line[i] == lookup_line[b])) match_idx[b] <= wr_trk_t'(i);
      end
    end
  end

endmodule
