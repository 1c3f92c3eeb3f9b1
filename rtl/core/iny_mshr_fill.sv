// Fill buffer of one read-tracker bank, one H2D Data write and one install read per cycle.
module iny_mshr_fill
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // H2D Data of this bank
    input logic       data_valid,
    input rd_trk_t    data_idx,
    input line_data_t data,

    // install reads
    input  logic       fill_rd_valid,
    input  rd_trk_t    fill_rd_idx,
    output line_data_t fill_rd_data
);

  localparam int unsigned NumTrk = RdTrkPerBank;
  localparam int unsigned NumFillCopies = 2;

  // COPIES
  // Two one-port copies with a location bit per entry give one read and one write per cycle. The
  // write goes to the copy that the read does not use, and the location bit follows it. The copy
  // to read is looked up with the read request and registered, so the array select only waits on
  // registers and the H2D Data valid. A data write in the request cycle moves the location bit, so
  // it is forwarded.
  logic                    fill_read_q;
  rd_trk_t                 fill_read_idx_q;
  logic                    fill_read_copy;
  logic                    fill_read_copy_q;
  logic                    fill_lookup_copy;
  logic                    fill_write_copy;
  logic       [NumTrk-1:0] fill_location_q;
  line_data_t              fill_copy_rdata  [NumFillCopies];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_read_q     <= 1'b0;
      fill_location_q <= '0;
    end else begin
      fill_read_q <= fill_rd_valid;
      if (data_valid) fill_location_q[data_idx] <= fill_write_copy;
    end
  end

  assign fill_lookup_copy = (data_valid && (data_idx == fill_rd_idx)) ? fill_write_copy : fill_location_q[fill_rd_idx];

  always_ff @(posedge clk) begin
    if (fill_rd_valid) begin
      fill_read_idx_q <= fill_rd_idx;
      fill_read_copy  <= fill_lookup_copy;
    end
    if (fill_read_q) fill_read_copy_q <= fill_read_copy;
  end

  assign fill_write_copy = fill_read_q ? !fill_read_copy : 1'b0;

  for (genvar copy = 0; copy < NumFillCopies; copy++) begin : g_fill_copy
    logic read_here;
    logic write_here;

    assign read_here  = fill_read_q && (fill_read_copy == 1'(copy));
    assign write_here = data_valid && (fill_write_copy == 1'(copy));

    iny_sram_1p #(
        .Depth(NumTrk),
        .Width(LineBits)
    ) u_fill (
        .clk  (clk),
        .ce   (read_here || write_here),
        .we   (write_here),
        .addr (write_here ? data_idx : fill_read_idx_q),
        .wdata(data),
        .rdata(fill_copy_rdata[copy])
    );
  end

  assign fill_rd_data = fill_copy_rdata[fill_read_copy_q];

endmodule
