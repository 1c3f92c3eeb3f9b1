// Proof model of the register file wrapper, with a free value for a read of the word being written.
module iny_rf_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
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

  (* anyseq *) logic [Width-1:0] collision_data;
  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
    if (rd_en) begin
      if (wr_en && (wr_addr == rd_addr)) begin
        rd_data <= collision_data;
      end else begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
