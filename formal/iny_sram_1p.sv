// Proof model of the one-port RAM wrapper, with a free read value in a write cycle.
module iny_sram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             ce,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  (* anyseq *) logic [Width-1:0] write_cycle_data;
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
        rdata <= write_cycle_data;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
