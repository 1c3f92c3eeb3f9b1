// S2 lookup of one set: 16-way tag compare, hit way and state, and the victim way.
module iny_tag_compare
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input  tag_t        tag,
    input  tag_row_t    tag_row,
    input  state_word_t state_word,
    output logic        hit,           // line in S, E or M
    output way_t        hit_way,
    output line_state_e hit_state,
    output logic        pending,       // line in P
    output logic        victim_valid,
    output way_t        victim_way,
    output line_state_e victim_state,
    output tag_t        victim_tag,
    output logic        flush_valid,   // some way holds a line
    output way_t        flush_way,
    output line_state_e flush_state,
    output tag_t        flush_tag,
    output logic        flush_more     // more than one way holds a line
);

  logic [NumWays-1:0] way_match;
  logic [NumWays-1:0] way_present;
  logic [NumWays-1:0] way_invalid;
  logic [NumWays-1:0] way_pending;
  logic [NumWays-1:0] hit_vec;

  // WAY COMPARE
  for (genvar way = 0; way < NumWays; way++) begin : g_way
    line_state_e state;
    assign state = line_state_e'(state_word[way*StateW+:StateW]);
    assign way_match[way] = (tag_row[way*TagW+:TagW] == tag);
    assign way_present[way] = (state == LINE_S) || (state == LINE_E) || (state == LINE_M);
    assign way_invalid[way] = !way_present[way] && (state != LINE_P);
    assign way_pending[way] = (state == LINE_P);
  end

  assign hit_vec = way_match & way_present;
  assign hit = (hit_vec != '0);
  assign pending = ((way_match & way_pending) != '0);

  always_comb begin
    hit_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (hit_vec[way]) hit_way = way_t'(way);
    end
  end

  assign hit_state = state_of(state_word, hit_way);

  // VICTIM
  iny_tag_plru u_plru (
      .invalid     (way_invalid),
      .pending     (way_pending),
      .plru        (state_word[PlruLsb+:PlruW]),
      .victim_valid(victim_valid),
      .victim_way  (victim_way)
  );

  assign victim_state = state_of(state_word, victim_way);
  assign victim_tag   = tag_row[victim_way*TagW+:TagW];

  // WHOLE-CACHE FLUSH PICK
  always_comb begin
    flush_way = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (way_present[way]) flush_way = way_t'(way);
    end
  end

  assign flush_valid = (way_present != '0);
  assign flush_more  = ((way_present & (way_present - 1'b1)) != '0);
  assign flush_state = state_of(state_word, flush_way);
  assign flush_tag   = tag_row[flush_way*TagW+:TagW];

endmodule
