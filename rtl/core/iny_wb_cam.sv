// Write-tracker line CAM: every busy tracker's line matched against each bank lookup.
module iny_wb_cam
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input wr_trk_lines_t                lines,
    input logic          [NumWrTrk-1:0] busy,

    // bank lookups, match registered
    input  logic       [NumBanks-1:0] lookup_valid,
    input  line_addr_t                lookup_line [NumBanks],
    output logic       [NumBanks-1:0] match_valid,
    output wr_trk_t                   match_idx   [NumBanks]
);

  // MATCH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        match_valid[b] <= 1'b0;
        for (int i = 0; i < NumWrTrk; i++) begin
          if (lookup_valid[b] && busy[i] && (lines[i] == lookup_line[b])) match_valid[b] <= 1'b1;
        end
      end
    end
  end

  // MATCHING INDEX
  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      match_idx[b] <= '0;
      for (int i = 0; i < NumWrTrk; i++) begin
        if (busy[i] && (lines[i] == lookup_line[b])) match_idx[b] <= wr_trk_t'(i);
      end
    end
  end

endmodule
