// Line operations from the AXI ports into the bank pipelines, one read and one write lane per port.
interface iny_lineop_if;
  import iny_pkg::*;

  logic [NumBanks-1:0][NumOpLanes-1:0] valid;
  logic [NumBanks-1:0][NumOpLanes-1:0] ready;
  line_op_t op[NumBanks][NumOpLanes];

  modport port(output valid, output op, input ready);
  modport bank(input valid, input op, output ready);
  modport monitor(input valid, input op, input ready);
endinterface
