// Hsiao (72,64) check-bit generator for one data-array word.
module iny_secded_enc (
    input  logic [63:0] data,
    input  logic        poison,  // store the poison signature
    output logic [ 7:0] check
);

  // CHECK-BIT MATRIX
  // Rows of the parity-check matrix over the data bits. Data columns are the 56 weight-3 bytes in
  // ascending order followed by the eight rotations of 8'h1f, so every row holds 26 ones.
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

  // Weight 7 is no column and no sum of two columns, so the decoder can tell a stored poison mark
  // apart from every single and double error.
  localparam logic [7:0] PoisonSyndrome = 8'h7f;

  always_comb begin
    for (int row = 0; row < 8; row++) begin
      check[row] = ^(data & RowMask[row]);
    end
    if (poison) check = check ^ PoisonSyndrome;
  end

endmodule
