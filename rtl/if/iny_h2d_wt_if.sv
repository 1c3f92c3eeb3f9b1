// H2D responses demultiplexed to the write trackers.
interface iny_h2d_wt_if;
  import iny_pkg::*;

  logic [1:0] rsp_valid;
  wr_trk_t rsp_idx[2];
  h2d_rsp_op_e rsp_opcode[2];
  go_state_e rsp_go_state[2];
  uqid_t rsp_uqid[2];

  // tracker state for message legality
  logic [NumWrTrk-1:0] busy;
  logic [NumWrTrk-1:0] expect_rsp;  // the tracker's request has been issued

  modport h2d(
      output rsp_valid,
      output rsp_idx,
      output rsp_opcode,
      output rsp_go_state,
      output rsp_uqid,
      input busy,
      input expect_rsp
  );
  modport wb(
      input rsp_valid,
      input rsp_idx,
      input rsp_opcode,
      input rsp_go_state,
      input rsp_uqid,
      output busy,
      output expect_rsp
  );
endinterface
