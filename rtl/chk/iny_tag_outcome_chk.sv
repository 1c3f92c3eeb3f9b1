// Assertions for the S2 outcome selects of a tag bank against a plain compare of the fully forwarded row.
module iny_tag_outcome_chk
  import iny_pkg::*;
  import iny_tag_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk,
    input logic rst_n,

    input logic        s2_valid,       // an op that read its tag row, so not an install
    input set_t        s2_set,
    input tag_t        s2_tag,
    input tag_row_t    s2_tag_row,     // without the S3 write
    input state_word_t s2_state_word,

    // S3 write as the decision gives it
    input logic        s3_same_set,
    input way_t        s3_way,
    input logic        state_write,
    input state_word_t state_mask,
    input state_word_t state_data,
    input logic        tag_write,
    input tag_row_t    tag_wdata,
    input logic        clear_set,
    input logic        plru_write,
    input way_t        plru_way,
    input way_t        victim_way_s3,
    input logic        tag_may_write,  // registered in S2, used by S0 for the snoop's tag half

    // results of the selects
    input logic        hit,
    input way_t        hit_way,
    input line_state_e hit_state,
    input logic        pending,
    input logic        victim_valid,
    input way_t        victim_way,
    input line_state_e victim_state,
    input line_addr_t  victim_line
);

  // REFERENCE ROW
  tag_row_t    ref_tag_row;
  state_word_t ref_state_word;

  always_comb begin
    ref_tag_row    = s2_tag_row;
    ref_state_word = s2_state_word;
    if (s3_same_set && tag_write) ref_tag_row = tag_wdata;
    if (s3_same_set && state_write) ref_state_word = (s2_state_word & ~state_mask) | (state_data & state_mask);
  end

  // REFERENCE COMPARE
  way_vec_t    ref_hit_vec;
  way_vec_t    ref_pending_vec;
  way_vec_t    ref_invalid;
  logic        ref_hit;
  way_t        ref_hit_way;
  logic        ref_victim_valid;
  way_t        ref_victim_way;

  for (genvar way = 0; way < NumWays; way++) begin : g_way
    line_state_e state;
    logic match;
    assign state = state_of(ref_state_word, way_t'(way));
    assign match = (ref_tag_row[way*TagW+:TagW] == s2_tag);
    assign ref_hit_vec[way] = match && (state == LINE_S || state == LINE_E || state == LINE_M);
    assign ref_pending_vec[way] = (state == LINE_P);
    assign ref_invalid[way] = !(state == LINE_S || state == LINE_E || state == LINE_M || state == LINE_P);
  end

  assign ref_hit = (ref_hit_vec != '0);

  always_comb begin
    ref_hit_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (ref_hit_vec[way]) ref_hit_way = way_t'(way);
    end
  end

  iny_tag_plru u_ref_plru (
      .invalid     (ref_invalid),
      .pending     (ref_pending_vec),
      .plru        (ref_state_word[PlruLsb+:PlruW]),
      .victim_valid(ref_victim_valid),
      .victim_way  (ref_victim_way)
  );

  logic ref_pending;
  always_comb begin
    ref_pending = 1'b0;
    for (int way = 0; way < NumWays; way++) begin
      if (ref_pending_vec[way] && ref_tag_row[way*TagW+:TagW] == s2_tag) ref_pending = 1'b1;
    end
  end

  // SELECTS EQUAL THE PLAIN COMPARE
  // Installs read no tags and use none of these results.
  a_outcome_hit :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |->
      (hit == ref_hit) && (pending == ref_pending));

  a_outcome_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && ref_hit |->
      (hit_way == ref_hit_way) && (hit_state == state_of(ref_state_word, ref_hit_way)));

  a_outcome_victim :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> victim_valid == ref_victim_valid);

  a_outcome_victim_way :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && ref_victim_valid |->
      (victim_way == ref_victim_way) && (victim_state == state_of(ref_state_word, ref_victim_way)) &&
      (victim_line == line_of(bank_t'(Bank), s2_set, ref_tag_row[ref_victim_way*TagW+:TagW])));

  // ONE WAY PER S3 OP
  // Apart from the recovery sweep, which S2 takes from registers, S3 writes only the state and tag of s3_way and
  // touches only that way.
  state_word_t other_ways;

  always_comb begin
    other_ways = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (way_t'(way) != s3_way) other_ways[way*StateW+:StateW] = '1;
    end
  end

  a_write_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) state_write && !clear_set |-> (state_mask & other_ways) == '0);

  a_touch_written_way :
  assert property (@(posedge clk) disable iff (!rst_n) plru_write && !clear_set |-> plru_way == s3_way);

  a_tag_written_way :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> victim_way_s3 == s3_way);

  a_tag_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tag_write |-> tag_may_write);

endmodule

bind iny_tag_bank iny_tag_outcome_chk #(
    .Bank(Bank)
) u_tag_outcome_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s2_valid     (s2_valid && s2_op.src != iny_tag_pkg::SRC_INSTALL),
    .s2_set       (s2_op.set),
    .s2_tag       (iny_pkg::tag_of(s2_op.line)),
    .s2_tag_row   (s2_tag_fwd),
    .s2_state_word(s2_state_fwd),
    .s3_same_set  (s3_same_set),
    .s3_way       (s3_way),
    .state_write  (state_write),
    .state_mask   (state_mask),
    .state_data   (state_data),
    .tag_write    (tag_write),
    .tag_wdata    (tag_wdata),
    .clear_set    (u_decide.clear_set),
    .plru_write   (plru_write),
    .plru_way     (u_decide.plru_way),
    .victim_way_s3(s3.victim_way),
    .tag_may_write(s3_tag_may_write),
    .hit          (u_lookup.s2_hit),
    .hit_way      (u_lookup.s2_hit_way),
    .hit_state    (u_lookup.s2_hit_state),
    .pending      (u_lookup.s2_pending),
    .victim_valid (u_lookup.s2_victim_valid),
    .victim_way   (u_lookup.s2_victim_way),
    .victim_state (u_lookup.s2_victim_state),
    .victim_line  (u_lookup.s2_victim_line)
);
