// Line writes from the data banks into a tracker data buffer.
interface iny_linebuf_if #(
    parameter int unsigned IdxW = 6
);
  import iny_pkg::*;

  logic valid;
  logic [IdxW-1:0] idx;
  line_data_t data;
  line_strb_t byte_en;
  logic poison;

  modport databank(output valid, output idx, output data, output byte_en, output poison);
  modport buffer(input valid, input idx, input data, input byte_en, input poison);
endinterface
