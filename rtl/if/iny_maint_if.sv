// Maintenance operations into the bank pipelines and CLFlush lookups.
interface iny_maint_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] op_valid;
  logic [NumBanks-1:0] op_ready;
  maint_op_t op[NumBanks];

  // S1 lookup of the CLFlush trackers, match registered for S2
  logic [NumBanks-1:0] lookup_valid;
  line_addr_t lookup_line[NumBanks];
  logic [NumBanks-1:0] match_valid;
  clf_trk_t match_idx[NumBanks];
  logic [NumClfTrk-1:0] clf_busy;
  logic [NumClfTrk-1:0] clf_retiring;

  // S3 allocation of a CLFlush tracker
  logic [NumBanks-1:0] clf_free_valid;
  clf_trk_t clf_free_idx;
  logic [NumBanks-1:0] clf_alloc_valid;
  line_addr_t clf_alloc_line[NumBanks];
  port_t clf_alloc_port[NumBanks];
  burst_t clf_alloc_burst[NumBanks];

  // tracker occupancy seen by the flush
  logic [NumBanks-1:0] bank_idle;  // no operation in S1..S3, replay buffer empty

  modport maint(
      output op_valid,
      input op_ready,
      output op,
      input lookup_valid,
      input lookup_line,
      output match_valid,
      output match_idx,
      output clf_busy,
      output clf_retiring,
      output clf_free_valid,
      output clf_free_idx,
      input clf_alloc_valid,
      input clf_alloc_line,
      input clf_alloc_port,
      input clf_alloc_burst,
      input bank_idle
  );
  modport bank(
      input op_valid,
      output op_ready,
      input op,
      output lookup_valid,
      output lookup_line,
      input match_valid,
      input match_idx,
      input clf_busy,
      input clf_retiring,
      input clf_free_valid,
      input clf_free_idx,
      output clf_alloc_valid,
      output clf_alloc_line,
      output clf_alloc_port,
      output clf_alloc_burst,
      output bank_idle
  );
endinterface
