// Bank pipeline to write trackers: lookup, live flags, allocation, snoop actions.
interface iny_wt_if;
  import iny_pkg::*;

  // S1 lookup, match registered for S2
  logic [NumBanks-1:0] lookup_valid;
  line_addr_t lookup_line[NumBanks];
  logic [NumBanks-1:0] match_valid;
  wr_trk_t match_idx[NumBanks];

  // live flags
  logic [NumWrTrk-1:0] busy;
  logic [NumWrTrk-1:0] retiring;  // frees this cycle
  logic [NumWrTrk-1:0] is_evict;  // DirtyEvict, CleanEvict or CleanEvictNoData
  logic [NumWrTrk-1:0] is_dirty;  // DirtyEvict
  logic [NumWrTrk-1:0] req_issued;
  logic [NumWrTrk-1:0] pull_committed;
  logic [NumWrTrk-1:0] data_left;
  logic [NumWrTrk-1:0] orphaned;  // timed out, busy until its late message

  // one allocation per cycle across banks: request in S2, grant used in S3
  logic [NumBanks-1:0] alloc_req;
  logic [NumBanks-1:0] alloc_req_weak;
  logic [NumBanks-1:0] alloc_gnt;
  wr_trk_t alloc_idx;
  logic [NumBanks-1:0] alloc_valid;
  wr_alloc_t alloc[NumBanks];

  // snoop decision in S3 on a matched tracker
  logic [NumBanks-1:0] snoop_valid;  // holds request issue and pull commit this cycle
  wr_trk_t snoop_idx[NumBanks];
  logic [NumBanks-1:0] snoop_cancel;  // evict not issued: retire without a message
  logic [NumBanks-1:0] snoop_take_data;  // send the buffered data for the snoop
  uqid_t snoop_uqid[NumBanks];

  modport bank(
      output lookup_valid,
      output lookup_line,
      input match_valid,
      input match_idx,
      input busy,
      input retiring,
      input is_evict,
      input is_dirty,
      input req_issued,
      input pull_committed,
      input data_left,
      input orphaned,
      output alloc_req,
      output alloc_req_weak,
      input alloc_gnt,
      input alloc_idx,
      output alloc_valid,
      output alloc,
      output snoop_valid,
      output snoop_idx,
      output snoop_cancel,
      output snoop_take_data,
      output snoop_uqid
  );
  modport wb(
      input lookup_valid,
      input lookup_line,
      output match_valid,
      output match_idx,
      output busy,
      output retiring,
      output is_evict,
      output is_dirty,
      output req_issued,
      output pull_committed,
      output data_left,
      output orphaned,
      input alloc_req,
      input alloc_req_weak,
      output alloc_gnt,
      output alloc_idx,
      input alloc_valid,
      input alloc,
      input snoop_valid,
      input snoop_idx,
      input snoop_cancel,
      input snoop_take_data,
      input snoop_uqid
  );
endinterface
