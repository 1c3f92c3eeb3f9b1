// Hsiao (72,64) syndrome check and single-bit correction for one data-array word.
module iny_secded_dec (
    input  logic [63:0] data,
    input  logic [ 7:0] check,
    output logic [63:0] data_out,
    output logic        single,    // one bit corrected
    output logic        double,    // uncorrectable
    output logic        poison     // stored poison signature
);

  // CHECK-BIT MATRIX
  // Same matrix as iny_secded_enc. Column i of the data part is bit i of every row.
  localparam logic [63:0] RowMask[8] = '{
      64'hf104225844b12cb7,
      64'he30844a88952555b,
      64'hc710893112649a6d,
      64'h8f2111c22388e38e,
      64'h1f421e043c0f03f0,
      64'h3e83e007c00ffc00,
      64'h7cfc0007fff00000,
      64'hf8fffff800000000
  };
  localparam logic [7:0] PoisonSyndrome = 8'h7f;

  logic [ 7:0] syndrome;
  logic [63:0] flip;
  logic        check_bit_error;

  // SYNDROME
  always_comb begin
    for (int row = 0; row < 8; row++) begin
      syndrome[row] = check[row] ^ (^(data & RowMask[row]));
    end
  end

  // COLUMN MATCH
  always_comb begin
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      logic [7:0] column;
      for (int row = 0; row < 8; row++) begin
        column[row] = RowMask[row][bit_index];
      end
      flip[bit_index] = (syndrome == column);
    end
  end

  assign check_bit_error = ($countones(syndrome) == 1);

  // RESULT
  assign data_out = data ^ flip;
  assign single = (|flip) || check_bit_error;
  assign poison = (syndrome == PoisonSyndrome);
  assign double = (syndrome != '0) && !single && !poison;

endmodule
