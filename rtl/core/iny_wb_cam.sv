// Write-tracker line CAM: the line of every tracker, matched against each bank lookup.
module iny_wb_cam
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line written at allocation, entry i from bank i modulo four
    input logic       [NumWrTrk-1:0] alloc_hit,
    input line_addr_t                alloc_line[NumBanks],
    input logic       [NumWrTrk-1:0] busy,

    // bank lookups, match registered
    input  logic       [NumBanks-1:0] lookup_valid,
    input  line_addr_t                lookup_line [NumBanks],
    output logic       [NumBanks-1:0] match_valid,
    output wr_trk_t                   match_idx   [NumBanks]
);

  // The CAM compares every line each cycle, so the lines are a packed array and stay in flops
  // rather than being taken for a RAM.
  logic [NumWrTrk-1:0][LineAddrW-1:0] line;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (alloc_hit[i]) line[i] <= alloc_line[i%NumBanks];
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
