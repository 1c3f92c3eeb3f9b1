// Simulation model of the fakeram_256x64 macro for the netlist checks.
module fakeram_256x64 #(
    localparam int unsigned Depth = 256,
    localparam int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  iny_gls_sram #(
      .Depth(Depth),
      .Width(Width)
  ) u_sram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
