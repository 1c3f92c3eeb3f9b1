// One-port RAM wrapper, one-cycle read, no write mask.
module iny_sram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef INY_ASAP7
  // MACRO TILING
  // Rows of 256 words use fakeram7_256x256 columns with a narrower macro for the remainder.
  // Arrays of 64 words or fewer use fakeram7_64x256.
  localparam bit Shallow = (Depth <= 64);
  localparam int unsigned MacroDepth = Shallow ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;
  localparam int unsigned NumFull = Width / 256;
  localparam int unsigned Remainder = Width % 256;
  localparam int unsigned NumCols = NumFull + ((Remainder != 0) ? 1 : 0);
  localparam int unsigned PadW = NumCols * 256;

  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [MacroAddrW-1:0] macro_addr;
  logic [PadW-1:0] wdata_pad;
  logic [NumRows-1:0][PadW-1:0] row_rdata;

  if (AddrW >= MacroAddrW) begin : g_addr_wide
    assign macro_addr = addr[MacroAddrW-1:0];
  end else begin : g_addr_narrow
    assign macro_addr = MacroAddrW'(addr);
  end
  assign wdata_pad = PadW'(wdata);
  if (NumRows > 1) begin : g_row_sel
    assign row = addr[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign row = '0;
  end

  always_ff @(posedge clk) begin
    if (ce) row_q <= row;
  end

  for (genvar r = 0; r < NumRows; r++) begin : g_row
    logic row_ce;
    assign row_ce = ce && (row == RowW'(r));
    for (genvar c = 0; c < NumCols; c++) begin : g_col
      localparam bit LastNarrow = (c == NumCols - 1) && (Remainder != 0);
      if (Shallow) begin : g_shallow
        fakeram7_64x256 u_macro (
            .clk(clk),
            .ce_in(row_ce),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*256+:256]),
            .rd_out(row_rdata[r][c*256+:256])
        );
      end else if (LastNarrow && Remainder <= 64) begin : g_narrow64
        fakeram_256x64 u_macro (
            .clk(clk),
            .ce_in(row_ce),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*256+:64]),
            .rd_out(row_rdata[r][c*256+:64])
        );
        assign row_rdata[r][c*256+64+:192] = '0;
      end else if (LastNarrow && Remainder <= 128) begin : g_narrow128
        fakeram_256x128 u_macro (
            .clk(clk),
            .ce_in(row_ce),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*256+:128]),
            .rd_out(row_rdata[r][c*256+:128])
        );
        assign row_rdata[r][c*256+128+:128] = '0;
      end else begin : g_full
        fakeram7_256x256 u_macro (
            .clk(clk),
            .ce_in(row_ce),
            .we_in(we),
            .addr_in(macro_addr),
            .wd_in(wdata_pad[c*256+:256]),
            .rd_out(row_rdata[r][c*256+:256])
        );
      end
    end
  end

  assign rdata = row_rdata[row_q][Width-1:0];

`else
  // BEHAVIORAL MODEL
  // Contents start random under --x-initial unique. A read in a write cycle returns random data
  // because the macro leaves it undefined.
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
        rdata <= random_word();
      end else begin
        rdata <= mem[addr];
      end
    end
  end

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int chunk = 0; chunk < (Width + 31) / 32; chunk++) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction
`endif

endmodule
