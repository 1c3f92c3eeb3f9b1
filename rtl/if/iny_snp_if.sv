// Snoop operations into the bank pipelines and their S3 decisions.
interface iny_snp_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] op_valid;
  logic [NumBanks-1:0] op_ready;
  snoop_op_t op[NumBanks];

  logic [NumBanks-1:0] result_valid;
  snoop_result_t result[NumBanks];

  modport snp(output op_valid, output op, input op_ready, input result_valid, input result);
  modport bank(input op_valid, input op, output op_ready, output result_valid, output result);
endinterface
