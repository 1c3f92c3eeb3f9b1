// Fill buffer reads by the data banks during installs.
interface iny_fill_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] rd_valid;
  rd_trk_t rd_idx[NumBanks];
  line_data_t rd_data[NumBanks];  // FillReadLatency cycles after rd_valid

  modport databank(output rd_valid, output rd_idx, input rd_data);
  modport mshr(input rd_valid, input rd_idx, output rd_data);
endinterface
