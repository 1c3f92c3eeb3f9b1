// Simulation model of the fakeregfile_64x64 macro for the netlist checks, timed as iny_rf_1r1w.
module fakeregfile_64x64 #(
    localparam int unsigned Depth = 64,
    localparam int unsigned Width = 64,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic             wen_in,
    input  logic [AddrW-1:0] raddr_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [Width-1:0] wmask_in,
    output logic [Width-1:0] rdata_out
);

  logic [Width-1:0] mem[Depth];

  // WRITE PORT
  // An unknown enable or address may have written any word, so the whole array goes to X.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < Depth; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ PORT
  // Reading the word written in the same cycle is undefined in the macro.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || $isunknown(waddr_in))) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

endmodule
