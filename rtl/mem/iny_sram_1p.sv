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
  // Rows of 256 words, or one row of 64 words for arrays of 64 words or fewer.
  localparam bit Shallow = (Depth <= 64);
  localparam int unsigned MacroDepth = Shallow ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;

  logic [RowW-1:0] row;
  logic [RowW-1:0] row_q;
  logic [MacroAddrW-1:0] macro_addr;
  logic [NumRows-1:0][Width-1:0] row_rdata;

  if (AddrW >= MacroAddrW) begin : g_addr_wide
    assign macro_addr = addr[MacroAddrW-1:0];
  end else begin : g_addr_narrow
    assign macro_addr = MacroAddrW'(addr);
  end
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

    iny_sram_row #(
        .Shallow(Shallow),
        .Width  (Width)
    ) u_row (
        .clk  (clk),
        .ce   (row_ce),
        .we   (we),
        .addr (macro_addr),
        .wdata(wdata),
        .rdata(row_rdata[r])
    );
  end

  assign rdata = row_rdata[row_q];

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
