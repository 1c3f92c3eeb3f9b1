// One AXI4 engine port: bursts into line operations, write buffer, reorder buffer, R and B.
module iny_axi_in
  import iny_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            awvalid,
    output logic                            awready,
    input  axi_id_t                         awid,
    input  logic              [  AddrW-1:0] awaddr,
    input  logic              [AxiLenW-1:0] awlen,
    input  logic              [        2:0] awsize,
    input  logic              [        1:0] awburst,
    input  logic                            awlock,
    input  logic              [        1:0] awuser,
    input  logic                            wvalid,
    output logic                            wready,
    input  line_data_t                      wdata,
    input  line_strb_t                      wstrb,
    input  logic                            wlast,
    output logic                            bvalid,
    input  logic                            bready,
    output axi_id_t                         bid,
    output logic              [        1:0] bresp,
    input  logic                            arvalid,
    output logic                            arready,
    input  axi_id_t                         arid,
    input  logic              [  AddrW-1:0] araddr,
    input  logic              [AxiLenW-1:0] arlen,
    input  logic              [        2:0] arsize,
    input  logic              [        1:0] arburst,
    input  logic                            arlock,
    output logic                            rvalid,
    input  logic                            rready,
    output axi_id_t                         rid,
    output line_data_t                      rdata,
    output logic              [        1:0] rresp,
    output logic                            rlast,
           iny_lineop_if.port               lineop,
           iny_wbuf_if.port                 wbuf,
           iny_rdret_if.port                rdret,
           iny_ord_if.port                  ord,
           iny_csr_if.unit                  csr
);

  // Exclusive accesses complete as normal accesses with OKAY, which tells the master the exclusive
  // failed. The lock bits and WLAST carry no information the walkers need, and the checker looks
  // at WLAST.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = awlock ^ arlock ^ wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ SIDE
  localparam int unsigned CompleteBurstMax = 16;  // longest burst that waits for all its lines

  logic read_valid;
  logic read_ready;
  line_addr_t read_line;
  rob_slot_t read_slot;
  logic read_inactive;

  iny_axi_in_rd #(
      .CompleteBurstMax(CompleteBurstMax)
  ) u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .ports_open    (csr.ports_open),
      .link_active   (csr.link_active),
      .link_down     (csr.link_down),
      .arvalid       (arvalid),
      .arready       (arready),
      .arid          (arid),
      .araddr        (araddr),
      .arlen         (arlen),
      .arsize        (arsize),
      .arburst       (arburst),
      .rvalid        (rvalid),
      .rready        (rready),
      .rid           (rid),
      .rdata         (rdata),
      .rresp         (rresp),
      .rlast         (rlast),
      .rdret_valid   (rdret.valid[Port]),
      .rdret_slot    (rdret.slot[Port]),
      .rdret_data    (rdret.data[Port]),
      .rdret_error   (rdret.error[Port]),
      .issue_valid   (read_valid),
      .issue_line    (read_line),
      .issue_slot    (read_slot),
      .issue_inactive(read_inactive),
      .issue_ready   (read_ready)
  );

  // WRITE SIDE
  logic write_valid;
  logic write_ready;
  line_addr_t write_line;
  logic write_full;
  wr_class_e write_class;
  wbuf_idx_t write_wbuf_idx;
  burst_t write_burst;
  axi_id_t write_id;
  logic write_inactive;
  logic drop_valid;
  wbuf_idx_t drop_idx;

  iny_axi_in_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .ports_open     (csr.ports_open),
      .link_active    (csr.link_active),
      .link_down      (csr.link_down),
      .awvalid        (awvalid),
      .awready        (awready),
      .awid           (awid),
      .awaddr         (awaddr),
      .awlen          (awlen),
      .awsize         (awsize),
      .awburst        (awburst),
      .awuser         (awuser),
      .wvalid         (wvalid),
      .wready         (wready),
      .wdata          (wdata),
      .wstrb          (wstrb),
      .bvalid         (bvalid),
      .bready         (bready),
      .bid            (bid),
      .bresp          (bresp),
      .wbuf_rd_valid  (wbuf.rd_valid[Port]),
      .wbuf_rd_idx    (wbuf.rd_idx[Port]),
      .wbuf_rd_release(wbuf.rd_release[Port]),
      .wbuf_rd_data   (wbuf.rd_data[Port]),
      .wbuf_rd_strb   (wbuf.rd_strb[Port]),
      .wbuf_free_valid(wbuf.free_valid[Port]),
      .wbuf_free_idx  (wbuf.free_idx[Port]),
      .drop_valid     (drop_valid),
      .drop_idx       (drop_idx),
      .open_valid     (ord.open_valid[Port]),
      .open_burst     (ord.open_burst[Port]),
      .open_lines     (ord.open_lines[Port]),
      .done_valid     (ord.done_valid[Port]),
      .done_burst     (ord.done_burst[Port]),
      .done_error     (ord.done_error[Port]),
      .seg_valid      (write_valid),
      .seg_ready      (write_ready),
      .seg_line       (write_line),
      .seg_full       (write_full),
      .seg_class      (write_class),
      .seg_wbuf_idx   (write_wbuf_idx),
      .seg_burst      (write_burst),
      .seg_id         (write_id),
      .seg_inactive   (write_inactive)
  );

  // LANES
  localparam int unsigned LaneDepth = 4;
  localparam int unsigned ReadLane = 2 * Port;
  localparam int unsigned WriteLane = 2 * Port + 1;

  logic [NumBanks-1:0] read_lane_valid;
  logic [NumBanks-1:0] read_lane_ready;
  line_op_t [NumBanks-1:0] read_lane_op;
  logic [NumBanks-1:0] write_lane_valid;
  logic [NumBanks-1:0] write_lane_ready;
  line_op_t [NumBanks-1:0] write_lane_op;

  iny_axi_in_lanes #(
      .Port     (Port),
      .LaneDepth(LaneDepth)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .link_down       (csr.link_down),
      .ordered_mask    (csr.ctrl.ordered_mask[Port]),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_line       (read_line),
      .read_slot       (read_slot),
      .read_inactive   (read_inactive),
      .write_valid     (write_valid),
      .write_ready     (write_ready),
      .write_line      (write_line),
      .write_full      (write_full),
      .write_class     (write_class),
      .write_wbuf_idx  (write_wbuf_idx),
      .write_burst     (write_burst),
      .write_id        (write_id),
      .write_inactive  (write_inactive),
      .drop_valid      (drop_valid),
      .drop_idx        (drop_idx),
      .fail_valid      (ord.fail_valid[Port]),
      .fail_burst      (ord.fail_burst[Port]),
      .weak_issue      (ord.weak_issue[Port]),
      .weak_pending    (ord.weak_pending[Port]),
      .weak_orphaned   (ord.weak_orphaned[Port]),
      .read_lane_valid (read_lane_valid),
      .read_lane_op    (read_lane_op),
      .read_lane_ready (read_lane_ready),
      .write_lane_valid(write_lane_valid),
      .write_lane_op   (write_lane_op),
      .write_lane_ready(write_lane_ready)
  );

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign lineop.valid[b][ReadLane] = read_lane_valid[b];
    assign lineop.op[b][ReadLane] = read_lane_op[b];
    assign read_lane_ready[b] = lineop.ready[b][ReadLane];

    assign lineop.valid[b][WriteLane] = write_lane_valid[b];
    assign lineop.op[b][WriteLane] = write_lane_op[b];
    assign write_lane_ready[b] = lineop.ready[b][WriteLane];
  end

endmodule
