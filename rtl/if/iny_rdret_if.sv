// Read return network from the data banks into the port reorder buffers.
interface iny_rdret_if;
  import iny_pkg::*;

  logic [NumPorts-1:0] valid;
  rob_slot_t slot[NumPorts];
  line_data_t data[NumPorts];
  logic [NumPorts-1:0] error;  // SLVERR for every beat of the line

  modport databank(output valid, output slot, output data, output error);
  modport port(input valid, input slot, input data, input error);
endinterface
