// Number of line operations that one AXI burst splits into.
module iny_axi_burst_lines
  import iny_pkg::*;
(
    input  logic         [       15:0] addr,           // address bits [15:0]
    input  logic         [        2:0] size,
    input  logic         [AxiLenW-1:0] len,
    input  logic         [        1:0] kind,
    output burst_lines_t               lines,
    output logic         [        3:0] wrap_line_mask  // line bits that wrap, zero unless WRAP spans lines
);

  localparam int unsigned SumW = 17;

  logic [SumW-1:0] size_mask;
  logic [SumW-1:0] aligned;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] last_beat;  // bits [5:0] are the byte offset of the last beat
  /* verilator lint_on UNUSEDSIGNAL */
  burst_lines_t incr_lines;
  logic [10:0] wrap_bytes;
  logic wrap_len_ok;
  logic wrap_lines;

  assign size_mask = (SumW'(1) << size) - 1'b1;
  assign aligned = SumW'(addr) & ~size_mask;

  // INCR
  // Beats after the first are size aligned and never straddle a line, so the count is the line of
  // the last beat minus the line of the first, plus one.
  assign last_beat = aligned + (SumW'(len) << size);
  assign incr_lines = burst_lines_t'(last_beat[SumW-1:LineOffsetW] - {1'b0, addr[15:LineOffsetW]}) + 1'b1;

  // WRAP
  assign wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  assign wrap_bytes = (11'(len[3:0]) + 11'd1) << size;
  assign wrap_lines = (wrap_bytes > 11'(LineBytes));

  always_comb begin
    lines = incr_lines;
    wrap_line_mask = '0;
    if (kind == BURST_FIXED) begin
      lines = burst_lines_t'(1);
    end else if ((kind == BURST_WRAP) && wrap_len_ok) begin
      lines = burst_lines_t'(1);
      if (wrap_lines) begin
        wrap_line_mask = 4'(wrap_bytes[10:LineOffsetW] - 1'b1);
        lines = burst_lines_t'(wrap_bytes[10:LineOffsetW]) + burst_lines_t'(aligned[LineOffsetW-1:0] != '0);
      end
    end
  end

endmodule
