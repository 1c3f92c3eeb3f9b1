// Assertions for one bank slice of the read trackers.
module iny_mshr_chk
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,

    input logic [RdTrkPerBank-1:0] busy,
    input logic [RdTrkPerBank-1:0] go_received,
    input logic [RdTrkPerBank-1:0] data_received,
    input logic [RdTrkPerBank-1:0] expect_no_data,
    input logic [RdTrkPerBank-1:0] queued,

    input logic                                  free_valid,
    input rd_trk_t                               free_idx,
    input logic                                  free_full,
    input logic     [$clog2(RdTrkPerBank+1)-1:0] free_count,
    input logic                                  init_active,
    input logic                                  alloc_valid,
    input logic                                  retire_valid,
    input rd_trk_t                               retire_idx,
    input logic                                  install_valid,
    input logic                                  install_ready,
    input install_t                              install,

    input logic    [1:0] rsp_valid,
    input rd_trk_t       rsp_idx   [2],
    input logic          data_valid,
    input rd_trk_t       data_idx,

    input logic       fill_rd_valid,
    input logic [1:0] fill_write,
    input logic [1:0] fill_read,

    input logic                                  req_valid,
    input logic                                  req_ready,
    input d2h_req_t                              req,
    input logic                                  req_queue_full,
    input logic     [$clog2(RdTrkPerBank+1)-1:0] req_count,

    input logic    install_pick,
    input rd_trk_t install_pick_idx,
    input logic    read_free
);

  localparam int unsigned NumTrk = RdTrkPerBank;

  // REFERENCE FLAGS
  // Kept here from the handshakes alone, independent of the tracker flags in the design.
  logic [NumTrk-1:0] allocated;
  logic [NumTrk-1:0] req_sent;
  logic [NumTrk-1:0] installed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      req_sent  <= '0;
      installed <= '0;
    end else begin
      if (alloc_valid) begin
        allocated[free_idx] <= 1'b1;
        req_sent[free_idx]  <= 1'b0;
        installed[free_idx] <= 1'b0;
      end
      if (retire_valid) allocated[retire_idx] <= 1'b0;
      if (req_valid && req_ready) req_sent[req.cqid[RdTrkW-1:0]] <= 1'b1;
      if (install_valid && install_ready) installed[install.rd_trk] <= 1'b1;
    end
  end

  // ALLOCATION AND RETIREMENT
  a_alloc_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_valid);

  a_free_idx_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !busy[free_idx] && !allocated[free_idx]);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> allocated[retire_idx] && busy[retire_idx]);

  a_retire_after_install :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> installed[retire_idx]);

  a_busy_matches :
  assert property (@(posedge clk) disable iff (!rst_n) busy == allocated);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) !init_active |-> int'(free_count) + $countones(busy) == NumTrk);

  a_free_list_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !free_full);

  // H2D APPLICATION
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    a_go_to_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[lane] |-> busy[rsp_idx[lane]] && !go_received[rsp_idx[lane]]);

    a_go_after_req :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[lane] |-> req_sent[rsp_idx[lane]]);
  end

  a_go_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_valid == 2'b11) |-> (rsp_idx[0] != rsp_idx[1]));

  a_data_to_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid |-> busy[data_idx] && !data_received[data_idx] && !expect_no_data[data_idx]);

  // INSTALLS
  a_install_busy :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> busy[install.rd_trk]);

  a_install_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && !install.aborted |-> go_received[install.rd_trk] &&
      (data_received[install.rd_trk] || expect_no_data[install.rd_trk]));

  a_install_once :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !installed[install.rd_trk]);

  a_install_orphan_zero :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !install.orphan);

  a_install_stable :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid && !install_ready |=> install_valid && $stable(
      install
  ));

  a_install_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n) install_pick |-> read_free);

  // GO and data applied in the pick cycle count as received
  a_install_pick_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_pick && !abort |-> busy[install_pick_idx] && !queued[install_pick_idx] &&
      (go_received[install_pick_idx] || (rsp_valid[0] && (rsp_idx[0] == install_pick_idx)) ||
       (rsp_valid[1] && (rsp_idx[1] == install_pick_idx))) &&
      (data_received[install_pick_idx] || expect_no_data[install_pick_idx] ||
       (data_valid && (data_idx == install_pick_idx))));

  a_abort_pick_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_pick && abort |-> busy[install_pick_idx] && !queued[install_pick_idx]);

  // An aborted install is a GO-Err that logs nothing.
  a_abort_as_go_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.aborted |-> (install.go_state == GO_ERR) && !install.poison);

  a_no_alloc_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !alloc_valid);

  a_no_req_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort && $past(abort) |-> !req_valid);

  a_queued_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (queued & ~busy) == '0);

  // FILL BUFFER
  a_fill_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_write != '0) |-> data_valid && $onehot(fill_write));

  a_fill_write_on_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> (fill_write != '0));

  a_fill_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_write & fill_read) == '0);

  a_fill_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) fill_rd_valid |=> $onehot(fill_read));

  // D2H REQUEST
  a_req_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> allocated[req.cqid[RdTrkW-1:0]] && !req_sent[req.cqid[RdTrkW-1:0]]);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort) req_valid && !req_ready |=> req_valid && $stable(req));

  // Requests are discarded at link-down while their trackers wait for the abort.
  a_req_count :
  assert property (@(posedge clk) disable iff (!rst_n || abort) int'(req_count) + int'(req_valid) == $countones(
      allocated & ~req_sent
  ));

  a_req_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !req_queue_full);

endmodule

bind iny_mshr_bank iny_mshr_chk u_mshr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .busy            (busy_q),
    .go_received     (go_q),
    .data_received   (data_q),
    .expect_no_data  (no_data_q),
    .queued          (queued_q),
    .free_valid      (free_valid),
    .free_idx        (free_idx),
    .free_full       (free_full),
    .free_count      (free_count),
    .init_active     (init_active),
    .alloc_valid     (alloc_valid),
    .retire_valid    (retire_valid),
    .retire_idx      (retire_idx),
    .install_valid   (install_valid),
    .install_ready   (install_ready),
    .install         (install),
    .rsp_valid       (rsp_valid),
    .rsp_idx         (rsp_idx),
    .data_valid      (data_valid),
    .data_idx        (data_idx),
    .fill_rd_valid   (fill_rd_valid),
    .fill_write      ({g_fill_copy[1].write_here, g_fill_copy[0].write_here}),
    .fill_read       ({g_fill_copy[1].read_here, g_fill_copy[0].read_here}),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req             (req),
    .req_queue_full  (req_queue_full),
    .req_count       (req_count),
    .install_pick    (install_pick),
    .install_pick_idx(install_pick_idx),
    .read_free       (read_free)
);
