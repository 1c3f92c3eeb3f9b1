// Same-set forwarding of one tag bank: the tag row and state word that S3 writes, given to the ops in S1 and S2.
module iny_tag_rows
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input set_t s1_set,
    input set_t s2_set,
    input set_t s3_set,

    // array reads of the op in S1
    input tag_row_t    tag_rdata    [2],
    input state_word_t s1_state_word,

    // S3 writes
    input logic        state_write,
    input state_word_t state_mask,
    input state_word_t state_data,
    input logic        tag_write,
    input tag_row_t    tag_wdata,

    // rows of the op in S2 with every older write applied
    output tag_row_t    s2_tag_row,
    output state_word_t s2_state_word
);

  // FORWARDING
  // Ops of one set run one cycle apart, so the rows read in S0 miss the writes of older ops still in the pipe.
  // The op in S1 takes the row held from last cycle's S3 and then this cycle's S3 write. The op in S2 takes this
  // cycle's S3 write. The held state row is the whole word, because a state read on the edge of a write to the
  // same word returns undefined data.
  logic s3_row_write;
  logic held_valid;
  set_t held_set;
  logic held_tag_write;
  tag_row_t held_tag_row;
  logic held_state_write;
  state_word_t held_state_word;
  state_word_t s3_state_word;
  tag_row_t s1_tag_row;
  state_word_t s1_state_fwd;
  tag_row_t s2_tag_read;
  state_word_t s2_state_read;

  assign s3_row_write = state_write || tag_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= s3_row_write;
    end
  end

  always_ff @(posedge clk) begin
    held_set         <= s3_set;
    held_tag_write   <= tag_write;
    held_tag_row     <= tag_wdata;
    held_state_write <= state_write;
    held_state_word  <= (s3_state_word & ~state_mask) | (state_data & state_mask);
  end

  always_comb begin
    s1_tag_row   = s1_set[0] ? tag_rdata[1] : tag_rdata[0];
    s1_state_fwd = s1_state_word;
    if (held_valid && held_set == s1_set) begin
      if (held_tag_write) s1_tag_row = held_tag_row;
      if (held_state_write) s1_state_fwd = held_state_word;
    end
    if (s3_row_write && s3_set == s1_set) begin
      if (tag_write) s1_tag_row = tag_wdata;
      if (state_write) s1_state_fwd = (s1_state_fwd & ~state_mask) | (state_data & state_mask);
    end
  end

  always_ff @(posedge clk) begin
    s2_tag_read   <= s1_tag_row;
    s2_state_read <= s1_state_fwd;
    s3_state_word <= s2_state_word;
  end

  always_comb begin
    s2_tag_row    = s2_tag_read;
    s2_state_word = s2_state_read;
    if (s3_row_write && s3_set == s2_set) begin
      if (tag_write) s2_tag_row = tag_wdata;
      if (state_write) s2_state_word = (s2_state_word & ~state_mask) | (state_data & state_mask);
    end
  end

endmodule
