// Maintenance operations into the bank pipelines, CLFlush lookups and allocation, and flush status.
interface iny_maint_if;
  import iny_pkg::*;

  logic [NumBanks-1:0] op_valid;
  logic [NumBanks-1:0] op_ready;
  maint_op_t op[NumBanks];

  // S3 result of a MOP_FLUSH op
  logic [NumBanks-1:0] flush_result;
  logic [NumBanks-1:0] flush_again;  // the set still holds a valid line

  // S1 lookup of the CLFlush trackers, match registered for S2
  logic [NumBanks-1:0] lookup_valid;
  line_addr_t lookup_line[NumBanks];
  logic [NumBanks-1:0] match_valid;
  clf_trk_t match_idx[NumBanks];
  logic [NumClfTrk-1:0] clf_busy;
  logic [NumClfTrk-1:0] clf_retiring;
  logic [NumClfTrk-1:0] clf_orphaned;

  // one CLFlush allocation per cycle across banks: request in S2, grant used in S3
  logic [NumBanks-1:0] clf_req;
  logic [NumBanks-1:0] clf_free_valid;
  clf_trk_t clf_free_idx;
  logic [NumBanks-1:0] clf_alloc_valid;
  line_addr_t clf_alloc_line[NumBanks];
  port_t clf_alloc_port[NumBanks];
  burst_t clf_alloc_burst[NumBanks];

  // tracker occupancy seen by the flush
  logic [NumBanks-1:0] trackers_idle;  // registered: no read tracker of the bank, no write tracker and no sweep op busy
  logic [NumBanks-1:0] sweep_lost;  // recovery sweep found an M line
  line_addr_t sweep_lost_line[NumBanks];
  logic cache_flushed_pending;  // CacheFlushed requested and its GO-I not yet in

  modport maint(
      output op_valid,
      input op_ready,
      output op,
      input flush_result,
      input flush_again,
      input lookup_valid,
      input lookup_line,
      output match_valid,
      output match_idx,
      output clf_busy,
      output clf_retiring,
      output clf_orphaned,
      input clf_req,
      output clf_free_valid,
      output clf_free_idx,
      input clf_alloc_valid,
      input clf_alloc_line,
      input clf_alloc_port,
      input clf_alloc_burst,
      input trackers_idle,
      output cache_flushed_pending,
      input sweep_lost,
      input sweep_lost_line
  );
  modport bank(
      input op_valid,
      output op_ready,
      input op,
      output flush_result,
      output flush_again,
      output lookup_valid,
      output lookup_line,
      input match_valid,
      input match_idx,
      input clf_busy,
      input clf_retiring,
      input clf_orphaned,
      output clf_req,
      input clf_free_valid,
      input clf_free_idx,
      output clf_alloc_valid,
      output clf_alloc_line,
      output clf_alloc_port,
      output clf_alloc_burst,
      output trackers_idle,
      input cache_flushed_pending,
      output sweep_lost,
      output sweep_lost_line
  );
endinterface
