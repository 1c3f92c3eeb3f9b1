// One row of ASAP7 RAM macros across the word, shared by the one-port RAM wrappers.
module iny_sram_row #(
    parameter  bit          Shallow    = 1'b0,            // 64-word macros, else 256-word
    parameter  int unsigned Width      = 256,
    localparam int unsigned MacroAddrW = Shallow ? 6 : 8
) (
    input  logic                  clk,
    input  logic                  ce,
    input  logic                  we,
    input  logic [MacroAddrW-1:0] addr,
    input  logic [     Width-1:0] wdata,
    output logic [     Width-1:0] rdata
);

`ifdef INY_ASAP7
  // MACRO COLUMNS
  // Columns of fakeram7_256x256 with a narrower macro for the remainder, or fakeram7_64x256 columns
  // in a shallow row.
  localparam int unsigned NumFull = Width / 256;
  localparam int unsigned Remainder = Width % 256;
  localparam int unsigned NumCols = NumFull + ((Remainder != 0) ? 1 : 0);
  localparam int unsigned PadW = NumCols * 256;

  logic [PadW-1:0] wdata_pad;
  logic [PadW-1:0] rdata_pad;

  assign wdata_pad = PadW'(wdata);

  for (genvar c = 0; c < NumCols; c++) begin : g_col
    localparam bit LastNarrow = (c == NumCols - 1) && (Remainder != 0);
    if (Shallow) begin : g_shallow
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata_pad[c*256+:256]),
          .rd_out(rdata_pad[c*256+:256])
      );
    end else if (LastNarrow && Remainder <= 64) begin : g_narrow64
      fakeram_256x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata_pad[c*256+:64]),
          .rd_out(rdata_pad[c*256+:64])
      );
      assign rdata_pad[c*256+64+:192] = '0;
    end else if (LastNarrow && Remainder <= 128) begin : g_narrow128
      fakeram_256x128 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata_pad[c*256+:128]),
          .rd_out(rdata_pad[c*256+:128])
      );
      assign rdata_pad[c*256+128+:128] = '0;
    end else begin : g_full
      fakeram7_256x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata_pad[c*256+:256]),
          .rd_out(rdata_pad[c*256+:256])
      );
    end
  end

  assign rdata = rdata_pad[Width-1:0];

`else
  // The behavioural RAM wrappers have no macro rows.
  $error("iny_sram_row is used only in the ASAP7 build");
`endif

endmodule
