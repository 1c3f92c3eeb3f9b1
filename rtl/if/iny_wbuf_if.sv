// Reads and releases of the port write buffers by the data banks.
interface iny_wbuf_if;
  import iny_pkg::*;

  // read request, data WbufReadLatency cycles later
  logic [NumPorts-1:0] rd_valid;
  wbuf_idx_t rd_idx[NumPorts];
  logic [NumPorts-1:0] rd_release;  // last use of the line
  line_data_t rd_data[NumPorts];
  line_strb_t rd_strb[NumPorts];

  // release without a read
  logic [NumPorts-1:0] free_valid;
  wbuf_idx_t free_idx[NumPorts];

  modport port(
      input rd_valid,
      input rd_idx,
      input rd_release,
      input free_valid,
      input free_idx,
      output rd_data,
      output rd_strb
  );
  modport databank(
      output rd_valid,
      output rd_idx,
      output rd_release,
      output free_valid,
      output free_idx,
      input rd_data,
      input rd_strb
  );
endinterface
