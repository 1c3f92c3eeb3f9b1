// Age matrix that grants the oldest requesting entry of each request vector, by order of allocation.
module iny_age_matrix #(
    parameter int unsigned Width = 4,
    parameter int unsigned Picks = 1   // request vectors sharing one order
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [Width-1:0]            alloc,    // one entry at most, which becomes the youngest
    input  logic [Picks-1:0][Width-1:0] request,
    output logic [Picks-1:0][Width-1:0] grant
);

  localparam int unsigned Pairs = Width * (Width - 1) / 2;

  // Each pair of entries keeps one bit, so the order is antisymmetric by construction.
  function automatic int unsigned pair(int unsigned first, int unsigned second);
    return first * Width - first * (first + 1) / 2 + second - first - 1;
  endfunction

  logic [Pairs-1:0] earlier;  // pair (i, j), i < j: entry i allocated before entry j
  logic [Width-1:0] older[Width];  // older[i][j]: entry j allocated before entry i

  // ORDER UPDATE
  for (genvar i = 0; i < Width; i++) begin : g_row
    for (genvar j = i + 1; j < Width; j++) begin : g_pair
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          earlier[pair(i, j)] <= 1'b0;
        end else if (alloc[j]) begin
          earlier[pair(i, j)] <= 1'b1;
        end else if (alloc[i]) begin
          earlier[pair(i, j)] <= 1'b0;
        end
      end
    end
  end

  // FULL MATRIX
  for (genvar i = 0; i < Width; i++) begin : g_older
    for (genvar j = 0; j < Width; j++) begin : g_entry
      if (j < i) begin : g_below
        assign older[i][j] = earlier[pair(j, i)];
      end else if (j > i) begin : g_above
        assign older[i][j] = !earlier[pair(i, j)];
      end else begin : g_self
        assign older[i][j] = 1'b0;
      end
    end
  end

  // OLDEST REQUEST
  always_comb begin
    for (int p = 0; p < Picks; p++) begin
      for (int i = 0; i < Width; i++) begin
        grant[p][i] = request[p][i] && ((request[p] & older[i]) == '0);
      end
    end
  end

endmodule
