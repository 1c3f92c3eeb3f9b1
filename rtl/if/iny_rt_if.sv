// Bank pipeline to read trackers: lookup, flags, allocation, installs.
interface iny_rt_if;
  import iny_pkg::*;

  // S1 lookup, match registered for S2
  logic [NumBanks-1:0] lookup_valid;
  line_addr_t lookup_line[NumBanks];
  logic [NumBanks-1:0] match_valid;
  rd_trk_t match_idx[NumBanks];

  // tracker flags, indexed by CQID[7:0]
  logic [NumRdTrk-1:0] busy;
  logic [NumRdTrk-1:0] go_received;
  logic [NumRdTrk-1:0] orphaned;  // timed out, busy until its late GO
  logic [NumRdTrk-1:0] at_limit;  // busy, not orphaned, not picked for its install, at age 7
  logic [NumRdTrk-1:0] data_done;  // H2D Data in, or none expected
  rt_change_t change[NumBanks];  // registered changes for the S3 correction of the flags read in S2

  // S3 allocation of the tracker the read-tracker unit has ready
  logic [NumBanks-1:0] free_valid;
  logic [NumBanks-1:0] alloc_valid;
  rd_alloc_t alloc[NumBanks];

  // installs into S0, retirement at the install's S3
  logic [NumBanks-1:0] install_valid;
  logic [NumBanks-1:0] install_ready;
  install_t install[NumBanks];
  logic [NumBanks-1:0] retire_valid;
  rd_trk_t retire_idx[NumBanks];

  modport bank(
      output lookup_valid,
      output lookup_line,
      input match_valid,
      input match_idx,
      input busy,
      input go_received,
      input orphaned,
      input at_limit,
      input data_done,
      input change,
      input free_valid,
      output alloc_valid,
      output alloc,
      input install_valid,
      output install_ready,
      input install,
      output retire_valid,
      output retire_idx
  );
  modport mshr(
      input lookup_valid,
      input lookup_line,
      output match_valid,
      output match_idx,
      output busy,
      output go_received,
      output orphaned,
      output at_limit,
      output data_done,
      output change,
      output free_valid,
      input alloc_valid,
      input alloc,
      output install_valid,
      input install_ready,
      output install,
      input retire_valid,
      input retire_idx
  );
endinterface
