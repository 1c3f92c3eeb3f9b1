// Line-operation completions into the write ordering unit.
interface iny_cmpl_if;
  import iny_pkg::*;
  // two lanes

  logic [NumCmplSrc-1:0] valid;
  completion_t cmpl[NumCmplSrc];

  modport source(output valid, output cmpl);
  modport ord(input valid, input cmpl);
endinterface
