// Data-array operations from bank S3 into the data bank queues.
interface iny_dataop_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] valid;
  data_op_t op[NumBanks];
  logic [NumBanks-1:0] credit;  // one queue entry freed

  modport bank(output valid, output op, input credit);
  modport databank(input valid, input op, output credit);
endinterface
