// H2D responses and data demultiplexed to the read trackers.
interface iny_h2d_rt_if;
  import iny_pkg::*;

  // both H2D Rsp lanes, lane 0 older
  logic [1:0] rsp_valid;
  bank_t rsp_bank[2];
  rd_trk_t rsp_idx[2];
  go_state_e rsp_go_state[2];

  logic data_valid;
  bank_t data_bank;
  rd_trk_t data_idx;
  line_data_t data;
  logic data_poison;

  // tracker state for message legality, indexed by CQID[7:0]
  logic [NumRdTrk-1:0] busy;
  logic [NumRdTrk-1:0] go_received;
  logic [NumRdTrk-1:0] data_received;
  logic [NumRdTrk-1:0] expect_no_data;  // RdOwnNoData
  logic [NumRdTrk-1:0] shared_only;  // RdShared
  logic [NumRdTrk-1:0] own;  // RdOwn or RdOwnNoData

  // allocations, for the line copy of the error log
  logic [NumBanks-1:0] alloc_valid;
  rd_trk_t alloc_idx[NumBanks];
  line_addr_t alloc_line[NumBanks];

  modport h2d(
      output rsp_valid,
      output rsp_bank,
      output rsp_idx,
      output rsp_go_state,
      output data_valid,
      output data_bank,
      output data_idx,
      output data,
      output data_poison,
      input busy,
      input go_received,
      input data_received,
      input expect_no_data,
      input shared_only,
      input own,
      input alloc_valid,
      input alloc_idx,
      input alloc_line
  );
  modport mshr(
      input rsp_valid,
      input rsp_bank,
      input rsp_idx,
      input rsp_go_state,
      input data_valid,
      input data_bank,
      input data_idx,
      input data,
      input data_poison,
      output busy,
      output go_received,
      output data_received,
      output expect_no_data,
      output shared_only,
      output own,
      output alloc_valid,
      output alloc_idx,
      output alloc_line
  );
endinterface
