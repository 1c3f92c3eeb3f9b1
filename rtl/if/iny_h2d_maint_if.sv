// H2D responses for the CLFlush trackers and CacheFlushed.
interface iny_h2d_maint_if;
  import iny_pkg::*;

  logic [1:0] rsp_valid;
  logic [1:0] rsp_cache_flushed;  // else a CLFlush tracker
  clf_trk_t rsp_idx[2];
  go_state_e rsp_go_state[2];

  logic [NumClfTrk-1:0] clf_busy;
  logic cache_flushed_busy;
  logic [NumClfTrk-1:0] clf_allocated;  // busy, GO seen or not
  line_addr_t clf_line[NumClfTrk];

  // with the H2D error event, its read tracker was allocated again before the line lookup
  logic err_line_unknown;

  modport h2d(
      output rsp_valid,
      output rsp_cache_flushed,
      output rsp_idx,
      output rsp_go_state,
      input clf_busy,
      input cache_flushed_busy,
      input clf_allocated,
      input clf_line,
      output err_line_unknown
  );
  modport maint(
      input rsp_valid,
      input rsp_cache_flushed,
      input rsp_idx,
      input rsp_go_state,
      output clf_busy,
      output cache_flushed_busy,
      output clf_allocated,
      output clf_line,
      input err_line_unknown
  );
endinterface
