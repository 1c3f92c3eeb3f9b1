// Tag and state arrays of one tag bank, with the write stage after S3 and the same-set forwarding of its rows.
module iny_tag_arrays
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S0 reads
    input logic s0_valid,
    input logic s0_reads_tags,
    input set_t s0_set,

    input set_t s1_set,
    input set_t s2_set,
    input set_t s3_set,

    // S3 writes, taken into the write stage
    input logic        state_write,
    input state_word_t state_mask,
    input state_word_t state_data,
    input logic        tag_write,
    input tag_row_t    tag_wdata,

    // recovery sweep of the set in S3, known from registers
    input logic     s3_clear,
    input way_vec_t s3_keep_ways,

    // rows of the op in S2 with every registered write applied, and S3 not yet
    output tag_row_t    s2_tag_row,
    output state_word_t s2_state_word,

    // rows of the op in S3 with every older write applied
    output tag_row_t s3_tag_row,

    // write stage, for the tag-half rule of S0
    output logic w_tag_write,
    output logic w_tag_half
);

  // WRITE STAGE
  // The S3 writes are registered here and leave for the macros in the next cycle, so no decision net reaches a
  // macro pin. The stage keeps the whole new state word, which the forwards below use in place of a merge.
  logic        w_state_write;
  set_t        w_set;
  state_word_t w_state_mask;
  state_word_t w_state_word;
  tag_row_t    w_tag_row;
  state_word_t s3_state_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_state_write <= 1'b0;
      w_tag_write   <= 1'b0;
    end else begin
      w_state_write <= state_write;
      w_tag_write   <= tag_write;
    end
  end

  always_ff @(posedge clk) begin
    w_set        <= s3_set;
    w_state_mask <= state_mask;
    w_state_word <= (s3_state_word & ~state_mask) | (state_data & state_mask);
    w_tag_row    <= tag_wdata;
  end

  assign w_tag_half = w_set[0];

  // ARRAYS
  state_word_t s1_state_word;
  tag_row_t tag_rdata[2];

  iny_rf_1r1w #(
      .Depth(SetsPerBank),
      .Width(StateWordW)
  ) u_state (
      .clk    (clk),
      .rd_en  (s0_valid),
      .rd_addr(s0_set),
      .rd_data(s1_state_word),
      .wr_en  (w_state_write),
      .wr_addr(w_set),
      .wr_data(w_state_word),
      .wr_mask(w_state_mask)
  );

  // S0 issues no tag read to the half that the write stage writes in its cycle.
  for (genvar half = 0; half < 2; half++) begin : g_tag_half
    logic read;
    logic write;
    logic [HalfSetW-1:0] addr;
    assign read  = s0_reads_tags && (s0_set[0] == half[0]);
    assign write = w_tag_write && (w_set[0] == half[0]);
    assign addr  = write ? HalfSetW'(w_set >> 1) : HalfSetW'(s0_set >> 1);

    iny_sram_1p #(
        .Depth(HalfSets),
        .Width(TagRowW)
    ) u_tags (
        .clk  (clk),
        .ce   (read || write),
        .we   (write),
        .addr (addr),
        .wdata(w_tag_row),
        .rdata(tag_rdata[half])
    );
  end

  // HOLDING REGISTER
  // The op in S0 reads the arrays on the edge that the write stage writes them and gets the old row, or for the
  // state word undefined data, so the write is held for one more cycle.
  logic held_valid;
  set_t held_set;
  logic held_tag_write;
  tag_row_t held_tag_row;
  logic held_state_write;
  state_word_t held_state_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= w_state_write || w_tag_write;
    end
  end

  always_ff @(posedge clk) begin
    held_set         <= w_set;
    held_tag_write   <= w_tag_write;
    held_tag_row     <= w_tag_row;
    held_state_write <= w_state_write;
    held_state_word  <= w_state_word;
  end

  // S1 FORWARD
  // The holding register, then the write stage. Both hold whole rows, and the younger one wins.
  tag_row_t    s1_tag_row;
  state_word_t s1_state_fwd;
  tag_row_t    s2_tag_read;
  state_word_t s2_state_read;

  always_comb begin
    s1_tag_row   = s1_set[0] ? tag_rdata[1] : tag_rdata[0];
    s1_state_fwd = s1_state_word;
    if (held_valid && held_set == s1_set) begin
      if (held_tag_write) s1_tag_row = held_tag_row;
      if (held_state_write) s1_state_fwd = held_state_word;
    end
    if (w_set == s1_set) begin
      if (w_tag_write) s1_tag_row = w_tag_row;
      if (w_state_write) s1_state_fwd = w_state_word;
    end
  end

  always_ff @(posedge clk) begin
    s2_tag_read   <= s1_tag_row;
    s2_state_read <= s1_state_fwd;
  end

  // S2 FORWARD
  // The write stage, then a recovery sweep in S3, which clears every way but the kept M ways and the pseudo-LRU
  // bits. The sweep depends on no S3 input, so it is applied here. The one-way write of any other S3 op reaches the
  // S2 compare only through the selects of iny_tag_outcome.
  state_word_t clear_mask;

  always_comb begin
    clear_mask = '1;
    for (int w = 0; w < NumWays; w++) begin
      if (s3_keep_ways[w]) clear_mask[w*StateW+:StateW] = '0;
    end
  end

  always_comb begin
    s2_tag_row    = s2_tag_read;
    s2_state_word = s2_state_read;
    if (w_set == s2_set) begin
      if (w_tag_write) s2_tag_row = w_tag_row;
      if (w_state_write) s2_state_word = w_state_word;
    end
    if (s3_clear && s3_set == s2_set) s2_state_word = s2_state_word & ~clear_mask;
  end

  // S3 ROWS
  // The decision of the op in S3 is merged here into the rows of the op behind it. The merge ends at these
  // registers.
  always_ff @(posedge clk) begin
    s3_tag_row    <= (tag_write && s3_set == s2_set) ? tag_wdata : s2_tag_row;
    s3_state_word <= (state_write && s3_set == s2_set) ?
        ((s2_state_word & ~state_mask) | (state_data & state_mask)) : s2_state_word;
  end

endmodule
