// H2D Rsp and Data input: the two channels and their shared error lane.
module iny_h2d_in
  import iny_pkg::*;
  import iny_h2d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    iny_h2d_rt_if.h2d    h2d_rt,
    iny_h2d_wt_if.h2d    h2d_wt,
    iny_h2d_maint_if.h2d h2d_maint,
    iny_csr_if.unit      csr,
    iny_event_if.source  events,

    input  logic              h2d_rsp0_valid,
    input  h2d_rsp_op_e       h2d_rsp0_opcode,
    input  cqid_t             h2d_rsp0_cqid,
    input  go_state_e         h2d_rsp0_go_state,
    input  uqid_t             h2d_rsp0_uqid,
    input  logic              h2d_rsp1_valid,
    input  h2d_rsp_op_e       h2d_rsp1_opcode,
    input  cqid_t             h2d_rsp1_cqid,
    input  go_state_e         h2d_rsp1_go_state,
    input  uqid_t             h2d_rsp1_uqid,
    output logic              h2d_rsp_ready,
    output logic        [1:0] h2d_rsp_credit_return,

    input  logic       h2d_data_valid,
    input  cqid_t      h2d_data_cqid,
    input  line_data_t h2d_data_data,
    input  logic       h2d_data_poison,
    output logic       h2d_data_ready,
    output logic       h2d_data_credit_return
);

  iny_h2d_drop_if #(.GenW(RdGenW)) drop ();

  // RSP LANES
  iny_h2d_rsp u_rsp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .link_active          (csr.link_active),
      .h2d_rt               (h2d_rt),
      .h2d_wt               (h2d_wt),
      .h2d_maint            (h2d_maint),
      .drop                 (drop),
      .h2d_rsp0_valid       (h2d_rsp0_valid),
      .h2d_rsp0_opcode      (h2d_rsp0_opcode),
      .h2d_rsp0_cqid        (h2d_rsp0_cqid),
      .h2d_rsp0_go_state    (h2d_rsp0_go_state),
      .h2d_rsp0_uqid        (h2d_rsp0_uqid),
      .h2d_rsp1_valid       (h2d_rsp1_valid),
      .h2d_rsp1_opcode      (h2d_rsp1_opcode),
      .h2d_rsp1_cqid        (h2d_rsp1_cqid),
      .h2d_rsp1_go_state    (h2d_rsp1_go_state),
      .h2d_rsp1_uqid        (h2d_rsp1_uqid),
      .h2d_rsp_ready        (h2d_rsp_ready),
      .h2d_rsp_credit_return(h2d_rsp_credit_return)
  );

  // DATA
  iny_h2d_data u_data (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .link_active           (csr.link_active),
      .h2d_rt                (h2d_rt),
      .h2d_wt                (h2d_wt),
      .h2d_maint             (h2d_maint),
      .drop                  (drop),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data_cqid         (h2d_data_cqid),
      .h2d_data_data         (h2d_data_data),
      .h2d_data_poison       (h2d_data_poison),
      .h2d_data_ready        (h2d_data_ready),
      .h2d_data_credit_return(h2d_data_credit_return)
  );

  // ERROR LANE
  iny_h2d_err u_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .h2d_rt   (h2d_rt),
      .h2d_maint(h2d_maint),
      .drop     (drop),
      .events   (events)
  );

endmodule
