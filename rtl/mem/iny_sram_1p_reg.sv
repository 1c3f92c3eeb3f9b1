// One-port RAM wrapper that registers the request per macro row, one-cycle read after the access.
module iny_sram_1p_reg #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             req_ce,    // access in the next cycle
    input  logic             req_we,
    input  logic [AddrW-1:0] req_addr,
    input  logic [Width-1:0] wdata,     // with the access
    output logic [Width-1:0] rdata      // the cycle after the access
);

`ifdef INY_ASAP7
  // MACRO TILING
  // Same tiling as iny_sram_1p. Each macro row has its own enable, write and address registers,
  // so no register drives the pins of more than one row. The write and address registers of a row
  // load only when the request goes to that row, which also keeps the copies apart in synthesis.
  localparam bit Shallow = (Depth <= 64);
  localparam int unsigned MacroDepth = Shallow ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (NumRows > 1) ? $clog2(NumRows) : 1;

  logic [RowW-1:0] req_row;
  logic [MacroAddrW-1:0] req_macro_addr;
  logic [RowW-1:0] access_row;
  logic [RowW-1:0] read_row;
  logic access;
  logic [NumRows-1:0][Width-1:0] row_rdata;

  if (AddrW >= MacroAddrW) begin : g_addr_wide
    assign req_macro_addr = req_addr[MacroAddrW-1:0];
  end else begin : g_addr_narrow
    assign req_macro_addr = MacroAddrW'(req_addr);
  end
  if (NumRows > 1) begin : g_row_sel
    assign req_row = req_addr[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign req_row = '0;
  end

  // Read row select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access <= 1'b0;
    end else begin
      access <= req_ce;
    end
  end

  always_ff @(posedge clk) begin
    if (req_ce) access_row <= req_row;
    if (access) read_row <= access_row;
  end

  for (genvar r = 0; r < NumRows; r++) begin : g_row
    logic                  row_req;
    logic                  row_ce;
    logic                  row_we;
    logic [MacroAddrW-1:0] row_addr;

    assign row_req = req_ce && (req_row == RowW'(r));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_ce <= 1'b0;
      end else begin
        row_ce <= row_req;
      end
    end

    always_ff @(posedge clk) begin
      if (row_req) begin
        row_we   <= req_we;
        row_addr <= req_macro_addr;
      end
    end

    iny_sram_row #(
        .Shallow(Shallow),
        .Width  (Width)
    ) u_row (
        .clk  (clk),
        .ce   (row_ce),
        .we   (row_we),
        .addr (row_addr),
        .wdata(wdata),
        .rdata(row_rdata[r])
    );
  end

  assign rdata = row_rdata[read_row];

`else
  // BEHAVIORAL MODEL
  // Contents start random under --x-initial unique. A read in a write cycle returns random data
  // because the macro leaves it undefined.
  logic [Width-1:0] mem[Depth];
  logic ce;
  logic we;
  logic [AddrW-1:0] addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce <= 1'b0;
    end else begin
      ce <= req_ce;
    end
  end

  always_ff @(posedge clk) begin
    if (req_ce) begin
      we   <= req_we;
      addr <= req_addr;
    end
  end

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
