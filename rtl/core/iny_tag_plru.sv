// Victim choice: first invalid way, else the pseudo-LRU walk over ways not fill pending.
module iny_tag_plru
  import iny_pkg::*;
(
    input  logic  [NumWays-1:0] invalid,       // state I
    input  logic  [NumWays-1:0] pending,       // state P
    input  plru_t               plru,
    output logic                victim_valid,
    output way_t                victim_way
);

  localparam int unsigned NumNodes = NumWays - 1;

  logic [NumWays-1:0] eligible;
  logic [NumNodes-1:0] left_open;
  logic [NumNodes-1:0] right_open;
  logic [2*NumWays-2:0] subtree_open;
  logic invalid_found;
  way_t first_invalid;
  way_t walk_way;

  // FIRST INVALID WAY
  always_comb begin
    invalid_found = 1'b0;
    first_invalid = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (invalid[way]) begin
        invalid_found = 1'b1;
        first_invalid = way_t'(way);
      end
    end
  end

  // ELIGIBLE SUBTREES
  // Heap numbering with the ways as leaves NumNodes..2*NumWays-2.
  assign eligible = ~pending;

  always_comb begin
    subtree_open = '0;
    for (int way = 0; way < NumWays; way++) begin
      subtree_open[NumNodes+way] = eligible[way];
    end
    for (int node = NumNodes - 1; node >= 0; node--) begin
      subtree_open[node] = subtree_open[2*node+1] | subtree_open[2*node+2];
    end
  end

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    assign left_open[node]  = subtree_open[2*node+1];
    assign right_open[node] = subtree_open[2*node+2];
  end

  // PLRU WALK
  always_comb begin
    int unsigned node;
    logic go_right;
    node = 0;
    walk_way = '0;
    for (int level = 0; level < WayW; level++) begin
      go_right = plru[node] ? right_open[node] : !left_open[node];
      walk_way[WayW-1-level] = go_right;
      node = 2 * node + 1 + int'(go_right);
    end
  end

  assign victim_valid = invalid_found || subtree_open[0];
  assign victim_way   = invalid_found ? first_invalid : walk_way;

endmodule
