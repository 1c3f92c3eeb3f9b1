// D2H message sources into the link schedulers.
interface iny_d2h_if;
  import iny_pkg::*;

  // requests: read trackers per bank, write trackers, maintenance
  logic [NumReqSrc-1:0] req_valid;
  logic [NumReqSrc-1:0] req_ready;  // taken into the output stage: issued
  d2h_req_t req[NumReqSrc];

  // snoop responses
  logic rsp_valid;
  logic rsp_ready;
  d2h_rsp_t rsp;

  // snoop data and pull data
  logic snp_data_valid;
  logic snp_data_ready;
  d2h_data_t snp_data;
  logic wr_data_valid;
  logic wr_data_ready;  // taken into the output stage: pull committed
  d2h_data_t wr_data;
  logic wr_data_sent;  // the staged message taken from wr_data transferred at the port

  modport arb(
      input req_valid,
      output req_ready,
      input req,
      input rsp_valid,
      output rsp_ready,
      input rsp,
      input snp_data_valid,
      output snp_data_ready,
      input snp_data,
      input wr_data_valid,
      output wr_data_ready,
      input wr_data,
      output wr_data_sent
  );
  modport mshr(output req_valid, input req_ready, output req);
  modport wb(output req_valid, input req_ready, output req, output wr_data_valid, input wr_data_ready,
             output wr_data, input wr_data_sent);
  modport maint(output req_valid, input req_ready, output req);
  modport snp(output rsp_valid, input rsp_ready, output rsp, output snp_data_valid,
              input snp_data_ready, output snp_data);
endinterface
