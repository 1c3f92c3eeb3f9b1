// H2D responses demultiplexed to the write trackers, and the write CQID bindings behind them.
interface iny_h2d_wt_if;
  import iny_pkg::*;

  logic [1:0] rsp_valid;
  wr_trk_t rsp_idx[2];
  wr_cqid_t rsp_cqid[2];
  h2d_rsp_op_e rsp_opcode[2];
  go_state_e rsp_go_state[2];
  uqid_t rsp_uqid[2];

  // binding at request issue, release one cycle after retirement
  logic bind_valid;
  wr_cqid_t bind_cqid;
  wr_trk_t bind_idx;
  line_addr_t bind_line;
  logic [1:0] release_valid;
  wr_cqid_t release_cqid[2];

  // tracker state for message legality
  logic [NumWrTrk-1:0] busy;
  logic [NumWrTrk-1:0] expect_rsp;  // the tracker's request has been issued

  modport h2d(
      output rsp_valid,
      output rsp_idx,
      output rsp_cqid,
      output rsp_opcode,
      output rsp_go_state,
      output rsp_uqid,
      input bind_valid,
      input bind_cqid,
      input bind_idx,
      input bind_line,
      input release_valid,
      input release_cqid,
      input busy,
      input expect_rsp
  );
  modport wb(
      input rsp_valid,
      input rsp_idx,
      input rsp_cqid,
      input rsp_opcode,
      input rsp_go_state,
      input rsp_uqid,
      output bind_valid,
      output bind_cqid,
      output bind_idx,
      output bind_line,
      output release_valid,
      output release_cqid,
      output busy,
      output expect_rsp
  );
endinterface
