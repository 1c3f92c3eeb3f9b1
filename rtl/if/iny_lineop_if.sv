// Line operations from the AXI ports into the bank pipelines.
interface iny_lineop_if;
  import iny_pkg::*;

  logic [NumPorts-1:0] valid;
  logic [NumPorts-1:0] ready;
  line_op_t op[NumPorts];

  modport port(output valid, output op, input ready);
  modport bank(input valid, input op, output ready);
  modport monitor(input valid, input op, input ready);
endinterface
