// Dropped H2D messages into the error lane, and the tracker state the checks share.
interface iny_h2d_drop_if #(
    parameter int unsigned GenW = 2
);
  import iny_pkg::*;

  // Rsp lanes, lane 0 older
  logic [1:0] rsp_valid;
  err_class_e rsp_class[2];
  cqid_t rsp_cqid[2];
  line_addr_t rsp_line[2];  // CLFlush tracker line, else 0
  logic [1:0] rsp_rd_named;  // line still to be read from the read-tracker copy
  logic [GenW-1:0] rsp_gen[2];

  // Data
  logic data_valid;
  cqid_t data_cqid;
  line_addr_t data_line;  // CLFlush tracker or bound write CQID line, else 0
  logic data_rd_named;
  logic [GenW-1:0] data_gen;

  // allocation generation of every read tracker, indexed by CQID[7:0]
  logic [NumRdTrk-1:0][GenW-1:0] rd_gen;

  // write CQID bindings
  logic [NumWrCqid-1:0] wr_bound;

  modport rsp(
      output rsp_valid,
      output rsp_class,
      output rsp_cqid,
      output rsp_line,
      output rsp_rd_named,
      output rsp_gen,
      output wr_bound,
      input rd_gen
  );
  modport data(
      output data_valid,
      output data_cqid,
      output data_line,
      output data_rd_named,
      output data_gen,
      input wr_bound,
      input rd_gen
  );
  modport err(
      input rsp_valid,
      input rsp_class,
      input rsp_cqid,
      input rsp_line,
      input rsp_rd_named,
      input rsp_gen,
      input data_valid,
      input data_cqid,
      input data_line,
      input data_rd_named,
      input data_gen,
      output rd_gen
  );
endinterface
