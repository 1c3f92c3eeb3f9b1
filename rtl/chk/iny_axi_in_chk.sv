// Assertions for the AXI port unit.
module iny_axi_in_chk
  import iny_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ports_open,
    input logic                          awready,
    input logic                          wvalid,
    input logic                          wready,
    input logic                          wlast,
    input logic                          arready,
    input logic                          rvalid,
    input logic                          rready,
    input axi_id_t                       rid,
    input line_data_t                    rdata,
    input logic       [             1:0] rresp,
    input logic                          rlast,
    input logic                          bvalid,
    input logic                          bready,
    input axi_id_t                       bid,
    input logic       [             1:0] bresp,
    input logic                          lineop_valid,
    input logic                          lineop_ready,
    input line_op_t                      lineop_op,
    input logic                          weak_pending,
    input logic                          weak_recent,
    input logic                          pick_write,
    input logic                          write_ordered,
    input logic                          beat_burst_last,
    input logic                          wbuf_rd_valid,
    input logic                          wbuf_rd_release,
    input wbuf_idx_t                     wbuf_rd_idx,
    input logic                          wbuf_free_valid,
    input wbuf_idx_t                     wbuf_free_idx,
    input logic       [   WbufDepth-1:0] free_vec,
    input logic                          rdret_valid,
    input rob_slot_t                     rdret_slot,
    input logic       [    RobDepth-1:0] rob_filled,
    input logic       [          RobW:0] rob_used,
    input logic                          done_valid,
    input burst_t                        done_burst,
    input logic       [WrBurstDepth-1:0] burst_done,
    input logic       [WrBurstDepth-1:0] burst_free
);

  // HANDSHAKES
  a_lineop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lineop_valid && !lineop_ready |=> lineop_valid && $stable(
      lineop_op
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable({bid, bresp}));

  a_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !ports_open |-> !awready && !wready && !arready);

  // The master must end every burst where AWLEN says.
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready |-> (wlast == beat_burst_last));

  // FENCE
  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n) pick_write && write_ordered |-> !weak_pending && !weak_recent);

  // WRITE BUFFER
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_valid && wbuf_rd_release |-> !free_vec[wbuf_rd_idx]);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_free_valid |-> !free_vec[wbuf_free_idx]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_rd_valid && wbuf_rd_release && wbuf_free_valid |-> (wbuf_rd_idx != wbuf_free_idx));

  // REORDER BUFFER
  a_rob_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_used <= (RobW + 1)'(RobDepth));

  a_rdret_once :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid |-> !rob_filled[rdret_slot] && (rob_used != '0));

  // BURSTS
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !burst_done[done_burst] && !burst_free[done_burst]);

endmodule

bind iny_axi_in iny_axi_in_chk u_axi_in_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ports_open     (csr.ports_open),
    .awready        (awready),
    .wvalid         (wvalid),
    .wready         (wready),
    .wlast          (wlast),
    .arready        (arready),
    .rvalid         (rvalid),
    .rready         (rready),
    .rid            (rid),
    .rdata          (rdata),
    .rresp          (rresp),
    .rlast          (rlast),
    .bvalid         (bvalid),
    .bready         (bready),
    .bid            (bid),
    .bresp          (bresp),
    .lineop_valid   (out_valid),
    .lineop_ready   (out_ready),
    .lineop_op      (out_op),
    .weak_pending   (ord.weak_pending[Port]),
    .weak_recent    (weak_recent),
    .pick_write     (pick_write),
    .write_ordered  (csr.ctrl.ordered_mask[Port][write_id]),
    .beat_burst_last(u_wr.beat_burst_last),
    .wbuf_rd_valid  (wbuf.rd_valid[Port]),
    .wbuf_rd_release(wbuf.rd_release[Port]),
    .wbuf_rd_idx    (wbuf.rd_idx[Port]),
    .wbuf_free_valid(wbuf.free_valid[Port]),
    .wbuf_free_idx  (wbuf.free_idx[Port]),
    .free_vec       (u_wr.free_vec),
    .rdret_valid    (rdret.valid[Port]),
    .rdret_slot     (rdret.slot[Port]),
    .rob_filled     (u_rd.rob_filled),
    .rob_used       (u_rd.rob_used),
    .done_valid     (ord.done_valid[Port]),
    .done_burst     (ord.done_burst[Port]),
    .burst_done     (u_wr.burst_done),
    .burst_free     (u_wr.burst_free)
);
