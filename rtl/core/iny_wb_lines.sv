// Write-tracker lines: the line of every tracker, written at allocation and read by index.
module iny_wb_lines
  import iny_pkg::*;
(
    input logic clk,

    // allocation, each entry from the bank that owns it
    input logic       [NumWrTrk-1:0] alloc_hit,
    input bank_t                     owner     [NumWrTrk],
    input line_addr_t                alloc_line[NumBanks],

    // reads for the offered request, the retire lanes and the answer lanes, registered
    input  logic             req_rd_valid,
    input  wr_trk_t          req_rd_idx,
    output line_addr_t       req_line,
    input  logic       [1:0] lane_rd_valid,
    input  wr_trk_t          lane_rd_idx    [2],
    output line_addr_t       lane_line      [2],
    input  logic       [1:0] answer_rd_valid,
    input  wr_trk_t          answer_rd_idx  [2],
    output line_addr_t       answer_line    [2],

    // every line, straight from the flops, for the lookup CAM
    output wr_trk_lines_t lines
);

  // The lines stay in flops, not a RAM, because the CAM compares all of them every cycle.

  // ALLOCATION
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumWrTrk; i++) begin
      if (alloc_hit[i]) lines[i] <= alloc_line[owner[i]];
    end
  end

  // READS
  // Each read is an AND-OR of the lines under a decoded index rather than an indexed select of the flat array,
  // which maps to far fewer cells. An index past the last tracker reads zero.
  function automatic line_addr_t read_line(wr_trk_lines_t all_lines, wr_trk_t idx);
    line_addr_t line;
    line = '0;
    for (int i = 0; i < NumWrTrk; i++) begin
      line |= all_lines[i] & {LineAddrW{idx == wr_trk_t'(i)}};
    end
    return line;
  endfunction

  always_ff @(posedge clk) begin
    if (req_rd_valid) req_line <= read_line(lines, req_rd_idx);
    for (int lane = 0; lane < 2; lane++) begin
      if (lane_rd_valid[lane]) lane_line[lane] <= read_line(lines, lane_rd_idx[lane]);
      if (answer_rd_valid[lane]) answer_line[lane] <= read_line(lines, answer_rd_idx[lane]);
    end
  end

endmodule
