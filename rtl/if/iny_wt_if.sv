// Bank pipeline to write trackers: lookup, flags, allocation, snoop actions.
interface iny_wt_if;
  import iny_pkg::*;

  // S1 lookup, match registered for S2
  logic [NumBanks-1:0] lookup_valid;
  line_addr_t lookup_line[NumBanks];
  logic [NumBanks-1:0] match_valid;
  wr_trk_t match_idx[NumBanks];

  // tracker flags
  logic [NumWrTrk-1:0] busy;
  logic [NumWrTrk-1:0] retiring;  // frees this cycle
  logic [NumWrTrk-1:0] is_evict;  // DirtyEvict, CleanEvict or CleanEvictNoData
  logic [NumWrTrk-1:0] is_dirty;  // DirtyEvict
  logic [NumWrTrk-1:0] req_issued;
  logic [NumWrTrk-1:0] pull_committed;
  logic [NumWrTrk-1:0] data_left;
  logic [NumWrTrk-1:0] orphaned;  // timed out, busy until its late message
  wt_change_t change;  // registered changes for the S3 correction of the flags read in S2

  // entries allocated ahead: a write entry that S0 claims and a victim entry that S3 takes, per bank
  logic [NumBanks-1:0] held_write_valid;  // unclaimed write entry in the bank register
  logic [NumBanks-1:0] held_victim_valid;  // victim entry in the bank register
  logic [NumBanks-1:0] write_want;  // a write that needs a tracker waits and the write register is empty
  logic [NumBanks-1:0] refill_write;  // load refill_idx into the write register
  logic [NumBanks-1:0] refill_victim;  // load refill_idx into the victim register
  wr_trk_t refill_idx[NumBanks];
  logic held_drop;  // link abort: registers and weak slots are cleared, entries go back free

  // S3 takes a held entry (allocation), or gives a claimed entry back unused
  logic [NumBanks-1:0] alloc_valid;
  wr_trk_t alloc_idx[NumBanks];
  wr_alloc_t alloc[NumBanks];
  logic [NumBanks-1:0] return_valid;
  wr_trk_t return_idx[NumBanks];

  // weak slots: granted while a weak write waits at a port queue head of the bank
  logic [NumBanks-1:0] weak_want;
  logic [NumBanks-1:0] weak_slot_valid;  // unclaimed slot in the bank register
  logic [NumBanks-1:0] weak_grant;
  logic weak_recall;  // WEAK_WRITE_CAP written: unclaimed slots go back
  logic [NumBanks-1:0] weak_return;  // an unclaimed or unused claimed slot goes back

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
      input change,
      output held_write_valid,
      output held_victim_valid,
      output write_want,
      input refill_write,
      input refill_victim,
      input refill_idx,
      input held_drop,
      output alloc_valid,
      output alloc_idx,
      output alloc,
      output return_valid,
      output return_idx,
      output weak_want,
      output weak_slot_valid,
      input weak_grant,
      input weak_recall,
      output weak_return,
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
      output change,
      input held_write_valid,
      input held_victim_valid,
      input write_want,
      output refill_write,
      output refill_victim,
      output refill_idx,
      output held_drop,
      input alloc_valid,
      input alloc_idx,
      input alloc,
      input return_valid,
      input return_idx,
      input weak_want,
      input weak_slot_valid,
      output weak_grant,
      output weak_recall,
      input weak_return,
      input snoop_valid,
      input snoop_idx,
      input snoop_cancel,
      input snoop_take_data,
      input snoop_uqid
  );
endinterface
