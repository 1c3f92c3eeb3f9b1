// S2 compare and victim of one tag bank, worked out for every write that S3 can give the way it holds.
module iny_tag_outcome
  import iny_pkg::*;
  import iny_tag_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    // S2 op and its rows with every registered write applied
    input set_t        set,
    input tag_t        tag,
    input tag_row_t    tag_row,
    input state_word_t state_word,

    // S3 op of the same set, from registers
    input logic s3_same_set,
    input way_t s3_way,       // the one way S3 can write
    input tag_t s3_tag,

    // S3 decision, used only in the final selects
    input logic        s3_way_write,
    input line_state_e s3_way_state,
    input logic        s3_tag_write,
    input logic        s3_plru_touch,

    output logic        hit,           // line in S, E or M
    output way_t        hit_way,
    output line_state_e hit_state,
    output logic        pending,       // line in P
    output logic        victim_valid,
    output way_t        victim_way,
    output line_state_e victim_state,
    output line_addr_t  victim_line,
    output logic        flush_valid,   // some way holds a line
    output way_t        flush_way,
    output line_state_e flush_state,
    output line_addr_t  flush_line,
    output logic        flush_more     // more than one way holds a line
);

  // Class of the written way as the victim walk sees it.
  typedef enum logic [1:0] {
    WAY_INVALID = 2'd0,
    WAY_PRESENT = 2'd1,
    WAY_PENDING = 2'd2
  } way_class_e;

  localparam int unsigned NumClasses = 3;

  function automatic way_class_e class_of(line_state_e state);
    if (state == LINE_S || state == LINE_E || state == LINE_M) return WAY_PRESENT;
    if (state == LINE_P) return WAY_PENDING;
    return WAY_INVALID;
  endfunction

  // WAY COMPARE FROM REGISTERS
  way_vec_t way_match;
  way_vec_t way_present;
  way_vec_t way_invalid;
  way_vec_t way_pending;
  way_vec_t written_way;
  way_vec_t above_written;

  for (genvar way = 0; way < NumWays; way++) begin : g_way
    line_state_e state;
    assign state = line_state_e'(state_word[way*StateW+:StateW]);
    assign way_match[way] = (tag_row[way*TagW+:TagW] == tag);
    assign way_present[way] = (state == LINE_S) || (state == LINE_E) || (state == LINE_M);
    assign way_invalid[way] = !way_present[way] && (state != LINE_P);
    assign way_pending[way] = (state == LINE_P);
    assign written_way[way] = s3_same_set && (s3_way == way_t'(way));
  end

  assign above_written = s3_same_set ? ((way_vec_t'('1) << s3_way) << 1) : '0;

  // OTHER WAYS
  way_vec_t hit_other;
  logic hit_other_valid;
  way_t hit_other_way;
  logic hit_other_above;
  logic pending_other;

  assign hit_other = way_match & way_present & ~written_way;
  assign hit_other_valid = (hit_other != '0);
  assign hit_other_above = ((hit_other & above_written) != '0);
  assign pending_other = ((way_match & way_pending & ~written_way) != '0);

  always_comb begin
    hit_other_way = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (hit_other[way]) hit_other_way = way_t'(way);
    end
  end

  // WRITTEN WAY
  line_state_e kept_state;
  way_class_e kept_class;
  logic tag_equal;

  assign kept_state = state_of(state_word, s3_way);
  assign kept_class = class_of(kept_state);
  assign tag_equal  = (s3_tag == tag);

  // VICTIM FOR EACH OUTCOME
  // Index [class][touch]: the class the written way ends in, and whether S3 touched it in the pseudo-LRU bits. A
  // way that takes a new tag is in P and never the victim, so every victim tag comes from the row.
  plru_t plru_kept;
  plru_t plru_touched;
  logic victim_valid_opt[NumClasses][2];
  way_t victim_way_opt[NumClasses][2];
  logic victim_written_opt[NumClasses][2];
  line_state_e victim_state_opt[NumClasses][2];
  line_addr_t victim_line_opt[NumClasses][2];

  assign plru_kept = state_word[PlruLsb+:PlruW];
  assign plru_touched = (plru_kept & ~plru_touch_mask(s3_way)) | (plru_touch_bits(s3_way) & plru_touch_mask(s3_way));

  for (genvar cls = 0; cls < NumClasses; cls++) begin : g_class
    for (genvar touch = 0; touch < 2; touch++) begin : g_touch
      way_vec_t invalid;
      way_vec_t pending_ways;
      assign invalid = (way_invalid & ~written_way) | ((cls == WAY_INVALID) ? written_way : '0);
      assign pending_ways = (way_pending & ~written_way) | ((cls == WAY_PENDING) ? written_way : '0);

      iny_tag_plru u_plru (
          .invalid     (invalid),
          .pending     (pending_ways),
          .plru        (touch ? plru_touched : plru_kept),
          .victim_valid(victim_valid_opt[cls][touch]),
          .victim_way  (victim_way_opt[cls][touch])
      );

      assign victim_written_opt[cls][touch] = written_way[victim_way_opt[cls][touch]];
      assign victim_state_opt[cls][touch] = state_of(state_word, victim_way_opt[cls][touch]);
      assign victim_line_opt[cls][touch] = line_of(bank_t'(Bank), set,
                                                   tag_row[victim_way_opt[cls][touch]*TagW+:TagW]);
    end
  end

  // FINAL SELECTS
  line_state_e final_state;
  way_class_e final_class;
  logic final_match;
  logic final_touch;
  logic written_hit;
  logic victim_written;

  assign final_state = (s3_same_set && s3_way_write) ? s3_way_state : kept_state;
  assign final_class = (s3_same_set && s3_way_write) ? class_of(s3_way_state) : kept_class;
  assign final_match = (s3_same_set && s3_tag_write) ? tag_equal : way_match[s3_way];
  assign final_touch = s3_same_set && s3_plru_touch;

  assign written_hit = s3_same_set && final_match && (final_class == WAY_PRESENT);
  assign hit = hit_other_valid || written_hit;
  assign pending = pending_other || (s3_same_set && final_match && (final_class == WAY_PENDING));

  // The highest matching way wins, as in a plain compare.
  always_comb begin
    hit_way   = hit_other_way;
    hit_state = state_of(state_word, hit_other_way);
    if (written_hit && !hit_other_above) begin
      hit_way   = s3_way;
      hit_state = final_state;
    end
  end

  assign victim_valid = victim_valid_opt[final_class][final_touch];
  assign victim_way = victim_way_opt[final_class][final_touch];
  assign victim_written = victim_written_opt[final_class][final_touch];
  assign victim_state = victim_written ? final_state : victim_state_opt[final_class][final_touch];
  assign victim_line = victim_line_opt[final_class][final_touch];

  // WHOLE-CACHE FLUSH PICK
  // Maintenance ops keep the set-hazard stall, so no S3 write of their set is pending here.
  always_comb begin
    flush_way = '0;
    for (int way = NumWays - 1; way >= 0; way--) begin
      if (way_present[way]) flush_way = way_t'(way);
    end
  end

  assign flush_valid = (way_present != '0);
  assign flush_more  = ((way_present & (way_present - 1'b1)) != '0);
  assign flush_state = state_of(state_word, flush_way);
  assign flush_line  = line_of(bank_t'(Bank), set, tag_row[flush_way*TagW+:TagW]);

endmodule
