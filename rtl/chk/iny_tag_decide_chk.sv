// Assertions for iny_tag_decide: the pseudo-LRU touch written with the state word and the CTRL value of a decision.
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
    input plru_t plru_data,

    // CTRL fields and the outputs that depend on them
    input logic          port_op,         // S3 holds an AXI line operation
    input lop_kind_e     kind,
    input logic          alloc_enable,
    input logic          rd_shared,
    input clean_policy_e clean_policy,
    input logic          rt_alloc_valid,
    input d2h_req_op_e   rt_opcode,
    input logic          rt_no_allocate,
    input logic          wt_alloc_valid,
    input d2h_req_op_e   wt_opcode,
    input logic          wt_victim,
    input logic          evict,           // the decision removes the line of evict_state
    input line_state_e   evict_state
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

  // ONE CTRL VALUE PER DECISION
  // Every field the decision uses is the register value of the decision cycle, so the read opcode, allocation and
  // the clean victim message of one op never mix an old and a new setting.
  logic clean_leaves;
  logic evict_clean;

  assign clean_leaves = (clean_policy == CLEAN_EVICT_NO_DATA) || (clean_policy == CLEAN_EVICT);
  assign evict_clean  = evict && (evict_state == LINE_S || evict_state == LINE_E);

  a_read_miss_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) port_op && kind == LOP_READ && rt_alloc_valid |->
      rt_opcode == ((alloc_enable && !rd_shared) ? D2H_RD_ANY : D2H_RD_SHARED) && rt_no_allocate == !alloc_enable);

  a_own_fill_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) port_op && kind == LOP_WR_OWN && rt_alloc_valid |->
      alloc_enable && !rt_no_allocate);

  a_own_strong_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) port_op && kind == LOP_WR_OWN && wt_alloc_valid && !wt_victim
      |-> !alloc_enable);

  a_clean_victim_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) evict_clean |-> wt_alloc_valid == clean_leaves);

  a_clean_opcode_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) wt_alloc_valid && wt_victim && wt_opcode != D2H_DIRTY_EVICT |->
      clean_leaves && wt_opcode == ((clean_policy == CLEAN_EVICT) ? D2H_CLEAN_EVICT : D2H_CLEAN_EVICT_NO_DATA));

endmodule

// The decision logic has no clock, so the checker sits in the bank and reads it by name.
bind iny_tag_bank iny_tag_decide_chk u_tag_decide_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .plru_write    (u_decide.plru_write),
    .clear_set     (u_decide.clear_set),
    .plru_way      (u_decide.plru_way),
    .plru_mask     (u_decide.state_mask[iny_tag_pkg::PlruLsb+:iny_pkg::PlruW]),
    .plru_data     (u_decide.state_data[iny_tag_pkg::PlruLsb+:iny_pkg::PlruW]),
    .port_op       (s3_valid && s3_op.src == iny_tag_pkg::SRC_PORT),
    .kind          (s3_op.kind),
    .alloc_enable  (ctrl.alloc_enable),
    .rd_shared     (ctrl.rd_shared),
    .clean_policy  (ctrl.clean_policy),
    .rt_alloc_valid(rt_alloc_valid),
    .rt_opcode     (rt_alloc.opcode),
    .rt_no_allocate(rt_alloc.no_allocate),
    .wt_alloc_valid(wt_alloc_valid),
    .wt_opcode     (wt_alloc.opcode),
    .wt_victim     (wt_alloc.victim),
    .evict         (s3_valid && u_decide.evict),
    .evict_state   (s3.evict_state)
);
