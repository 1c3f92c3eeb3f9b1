// Snoop operations into the bank pipelines and their S3 decisions.
interface iny_snp_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] op_valid;
  logic [NumBanks-1:0] op_ready;
  snoop_op_t op[NumBanks];
  logic [NumBanks-1:0] next_valid;  // a snoop is offered from the next cycle
  logic [NumBanks-1:0] next_half;  // the tag-array half of its set

  logic [NumBanks-1:0] result_valid;
  snoop_result_t result[NumBanks];

  modport snp(output op_valid, output op, output next_valid, output next_half, input op_ready, input result_valid,
              input result);
  modport bank(input op_valid, input op, input next_valid, input next_half, output op_ready, output result_valid,
               output result);
endinterface
