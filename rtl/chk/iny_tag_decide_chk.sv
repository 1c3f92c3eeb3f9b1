// Assertions for iny_tag_decide: the pseudo-LRU touch written with the state word.
module iny_tag_decide_chk
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  plru_write,
    input logic  clear_set,
    input way_t  plru_way,
    input plru_t plru_mask,
    input plru_t plru_data
);

  // PATH OF THE TOUCHED WAY
  // Recomputed here from the heap numbering: node 0 is the root and a node bit of 1 points right.
  plru_t path_nodes;
  plru_t path_away;

  always_comb begin
    int unsigned node;
    logic way_bit;
    path_nodes = '0;
    path_away = '0;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      way_bit = plru_way[WayW-1-level];
      path_nodes[node] = 1'b1;
      path_away[node] = !way_bit;
      node = 2 * node + (way_bit ? 2 : 1);
    end
  end

  // Every node on the path is written and points away from the way just used.
  a_plru_touch_path :
  assert property (@(posedge clk) disable iff (!rst_n) plru_write && !clear_set |->
      ((plru_mask & path_nodes) == path_nodes) && ((plru_data & path_nodes) == path_away));

  // Nodes off the path keep their value.
  a_plru_touch_only_path :
  assert property (@(posedge clk) disable iff (!rst_n) plru_write && !clear_set |-> (plru_mask & ~path_nodes) == '0);

endmodule

// The decision logic has no clock, so the checker sits in the bank and reads it by name.
bind iny_tag_bank iny_tag_decide_chk u_tag_decide_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .plru_write(u_decide.plru_write),
    .clear_set (u_decide.clear_set),
    .plru_way  (u_decide.plru_way),
    .plru_mask (u_decide.state_mask[iny_tag_pkg::PlruLsb+:iny_pkg::PlruW]),
    .plru_data (u_decide.state_data[iny_tag_pkg::PlruLsb+:iny_pkg::PlruW])
);
