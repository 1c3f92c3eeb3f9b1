// Register file wrapper with one read port, one masked write port, one-cycle read.
module iny_rf_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic [Width-1:0] wr_mask
);

`ifdef INY_ASAP7
  // MACRO TILING
  // fakeregfile_64x64 tiles, rows of 64 words and columns of 64 bits.
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroAddrW = 6;
  localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
  localparam int unsigned NumCols = (Width + 63) / 64;
  localparam int unsigned PadW = NumCols * 64;

  logic [RowW-1:0] rd_row;
  logic [RowW-1:0] rd_row_q;
  logic [RowW-1:0] wr_row;
  logic [MacroAddrW-1:0] rd_macro_addr;
  logic [MacroAddrW-1:0] wr_macro_addr;
  logic [PadW-1:0] wr_data_pad;
  logic [PadW-1:0] wr_mask_pad;
  logic [NumRows-1:0][PadW-1:0] row_rdata;

  assign rd_macro_addr = MacroAddrW'(rd_addr);
  assign wr_macro_addr = MacroAddrW'(wr_addr);
  assign wr_data_pad = PadW'(wr_data);
  assign wr_mask_pad = PadW'(wr_mask);
  if (NumRows > 1) begin : g_row_sel
    assign rd_row = rd_addr[AddrW-1:MacroAddrW];
    assign wr_row = wr_addr[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_row_q <= rd_row;
  end

  for (genvar r = 0; r < NumRows; r++) begin : g_row
    for (genvar c = 0; c < NumCols; c++) begin : g_col
      fakeregfile_64x64 u_macro (
          .rclk(clk),
          .wclk(clk),
          .ren_in(rd_en && (rd_row == RowW'(r))),
          .wen_in(wr_en && (wr_row == RowW'(r))),
          .raddr_in(rd_macro_addr),
          .waddr_in(wr_macro_addr),
          .wdata_in(wr_data_pad[c*64+:64]),
          .wmask_in(wr_mask_pad[c*64+:64]),
          .rdata_out(row_rdata[r][c*64+:64])
      );
    end
  end

  assign rd_data = row_rdata[rd_row_q][Width-1:0];

`else
  // BEHAVIORAL MODEL
  // Contents start random under --x-initial unique. A read of the word written in the same cycle
  // returns random data because the macro leaves it undefined.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        rd_data <= random_word();
      end else begin
        rd_data <= mem[rd_addr];
      end
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = Width'({word, 32'($urandom)});
    end
    return word;
  endfunction
`endif

endmodule
