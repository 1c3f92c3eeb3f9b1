// Beat walker of one AXI burst that marks where each 64-byte line ends.
module iny_axi_burst
  import iny_pkg::*;
#(
    localparam int unsigned OffsetW = 10
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     load,
    input  logic       [OffsetW-1:0] load_offset,  // address bits [9:0]
    input  logic       [        2:0] load_size,
    input  logic       [AxiLenW-1:0] load_len,
    input  logic       [        1:0] load_kind,
    input  logic                     step,
    output logic                     active,
    output logic       [        3:0] line_index,   // address bits [9:6] of this beat
    output logic                     line_last,    // the line changes after this beat
    output logic                     burst_last,
    output logic                     carry,        // INCR crossed 1 KiB, the upper line bits step
    output line_strb_t               lane_mask     // bytes of the line inside this beat
);

  typedef enum logic [1:0] {
    WALK_INCR,
    WALK_WRAP,
    WALK_FIXED
  } walk_e;

  walk_e walk;
  walk_e load_walk;
  logic [2:0] size;
  logic [OffsetW-1:0] offset;
  logic [OffsetW-1:0] wrap_mask;
  logic [OffsetW-1:0] load_wrap_mask;
  logic [AxiLenW-1:0] remaining;
  logic [OffsetW-1:0] size_bytes;
  logic [OffsetW-1:0] load_size_bytes;
  logic [OffsetW-1:0] aligned;
  logic [OffsetW:0] sum;
  logic [OffsetW-1:0] next_offset;
  logic wrap_len_ok;

  // LOAD DECODE
  // A WRAP burst with a length other than 2, 4, 8 or 16 beats, or the reserved burst type, walks as
  // INCR so that the walker and the line count still agree.
  assign load_size_bytes = OffsetW'(1) << load_size;
  assign wrap_len_ok = (load_len == 8'd1) || (load_len == 8'd3) || (load_len == 8'd7) || (load_len == 8'd15);
  always_comb begin
    load_walk = WALK_INCR;
    if (load_kind == BURST_FIXED) load_walk = WALK_FIXED;
    else if ((load_kind == BURST_WRAP) && wrap_len_ok) load_walk = WALK_WRAP;
  end
  assign load_wrap_mask = (OffsetW'(load_len[3:0]) << load_size) | (load_size_bytes - 1'b1);

  // NEXT BEAT
  assign size_bytes = OffsetW'(1) << size;
  assign aligned = offset & ~(size_bytes - 1'b1);
  assign sum = {1'b0, aligned} + {1'b0, size_bytes};

  always_comb begin
    next_offset = sum[OffsetW-1:0];
    carry = sum[OffsetW];
    if (walk == WALK_WRAP) begin
      next_offset = (offset & ~wrap_mask) | (sum[OffsetW-1:0] & wrap_mask);
      carry = 1'b0;
    end else if (walk == WALK_FIXED) begin
      next_offset = offset;
      carry = 1'b0;
    end
  end

  assign line_index = offset[OffsetW-1:LineOffsetW];
  assign burst_last = (remaining == '0);
  assign line_last  = burst_last || carry || (next_offset[OffsetW-1:LineOffsetW] != offset[OffsetW-1:LineOffsetW]);

  // BEAT LANES
  logic [LineOffsetW-1:0] lane_first;
  logic [LineOffsetW-1:0] lane_span;  // offset bits inside one beat

  assign lane_first = offset[LineOffsetW-1:0];
  assign lane_span  = ~(LineOffsetW'('1) << size);

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      lane_mask[i] = (((LineOffsetW'(i) ^ lane_first) & ~lane_span) == '0) && (LineOffsetW'(i) >= lane_first);
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (load) begin
      active <= 1'b1;
    end else if (step && burst_last) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      walk <= load_walk;
      size <= load_size;
      wrap_mask <= load_wrap_mask;
      remaining <= load_len;
      offset <= load_offset;
    end else if (step) begin
      remaining <= remaining - 1'b1;
      offset <= next_offset;
    end
  end

endmodule
