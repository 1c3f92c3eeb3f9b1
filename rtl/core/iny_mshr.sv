// Read trackers of all banks and their shared error lane.
module iny_mshr
  import iny_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          iny_rt_if.mshr      rt,
          iny_h2d_rt_if.mshr  h2d_rt,
          iny_fill_if.mshr    fill,
          iny_d2h_if.mshr     d2h,
          iny_csr_if.unit     csr,
          iny_event_if.source events
);

  localparam int unsigned TickW = 24;  // TIMEOUT_TICK.TICK

  // AGE TICK
  // One counter for every read tracker. The period is registered first, so a new TIMEOUT_TICK
  // applies from the next cycle, and a count already past a smaller new period ticks at once.
  logic             tick_enable_q;
  logic [TickW-1:0] tick_last_q;  // period minus one
  logic [TickW-1:0] tick_count_q;
  logic             tick_end;
  logic             age_tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_enable_q <= 1'b0;
      tick_last_q   <= '0;
      tick_count_q  <= '0;
      age_tick_q    <= 1'b0;
    end else begin
      tick_enable_q <= (csr.ctrl.timeout_tick != '0);
      tick_last_q   <= csr.ctrl.timeout_tick - 1'b1;
      tick_count_q  <= (!tick_enable_q || tick_end) ? '0 : tick_count_q + 1'b1;
      age_tick_q    <= tick_end;
    end
  end

  assign tick_end = tick_enable_q && (tick_count_q >= tick_last_q);

  // BANK SLICES
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_busy;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_go_received;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_data_received;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_expect_no_data;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_shared_only;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_own;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_orphaned;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_at_limit;
  logic       [NumBanks-1:0][RdTrkPerBank-1:0] bank_data_done;
  logic       [NumBanks-1:0]                   bank_err_valid;
  err_event_t                                  bank_err            [NumBanks];
  logic       [NumBanks-1:0]                   bank_err_grant;
  logic       [NumBanks-1:0]                   bank_free_valid;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [1:0] rsp_valid;
    logic       data_valid;

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign rsp_valid[lane] = h2d_rt.rsp_valid[lane] && (h2d_rt.rsp_bank[lane] == bank_t'(b));
    end
    assign data_valid = h2d_rt.data_valid && (h2d_rt.data_bank == bank_t'(b));

    iny_mshr_bank #(
        .Bank(b)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .abort         (!csr.link_active),
        .age_tick      (age_tick_q),
        .lookup_valid  (rt.lookup_valid[b]),
        .lookup_line   (rt.lookup_line[b]),
        .match_valid   (rt.match_valid[b]),
        .match_idx     (rt.match_idx[b]),
        .busy          (bank_busy[b]),
        .go_received   (bank_go_received[b]),
        .data_received (bank_data_received[b]),
        .expect_no_data(bank_expect_no_data[b]),
        .shared_only   (bank_shared_only[b]),
        .own           (bank_own[b]),
        .orphaned      (bank_orphaned[b]),
        .at_limit      (bank_at_limit[b]),
        .data_done     (bank_data_done[b]),
        .change        (rt.change[b]),
        .free_valid    (bank_free_valid[b]),
        .alloc_valid   (rt.alloc_valid[b]),
        .alloc         (rt.alloc[b]),
        .alloc_idx     (h2d_rt.alloc_idx[b]),
        .install_valid (rt.install_valid[b]),
        .install_ready (rt.install_ready[b]),
        .install       (rt.install[b]),
        .retire_valid  (rt.retire_valid[b]),
        .retire_idx    (rt.retire_idx[b]),
        .rsp_valid     (rsp_valid),
        .rsp_idx       (h2d_rt.rsp_idx),
        .rsp_go_state  (h2d_rt.rsp_go_state),
        .data_valid    (data_valid),
        .data_idx      (h2d_rt.data_idx),
        .data          (h2d_rt.data),
        .data_poison   (h2d_rt.data_poison),
        .fill_rd_valid (fill.rd_valid[b]),
        .fill_rd_idx   (fill.rd_idx[b]),
        .fill_rd_data  (fill.rd_data[b]),
        .req_valid     (d2h.req_valid[b]),
        .req_ready     (d2h.req_ready[b]),
        .req           (d2h.req[b]),
        .err_valid     (bank_err_valid[b]),
        .err           (bank_err[b]),
        .err_taken     (bank_err_grant[b])
    );

    assign h2d_rt.alloc_line[b] = rt.alloc[b].line;
  end

  // ALLOCATION
  assign rt.free_valid         = bank_free_valid;
  assign h2d_rt.alloc_valid    = rt.alloc_valid;

  // TRACKER FLAGS
  assign rt.busy               = bank_busy;
  assign rt.go_received        = bank_go_received;
  assign rt.orphaned           = bank_orphaned;
  assign rt.at_limit           = bank_at_limit;
  assign rt.data_done          = bank_data_done;
  assign h2d_rt.busy           = bank_busy;
  assign h2d_rt.go_received    = bank_go_received;
  assign h2d_rt.data_received  = bank_data_received;
  assign h2d_rt.expect_no_data = bank_expect_no_data;
  assign h2d_rt.shared_only    = bank_shared_only;
  assign h2d_rt.own            = bank_own;

  // ERROR LANE
  iny_err_merge #(
      .Width(NumBanks)
  ) u_err_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .err_valid(bank_err_valid),
      .err_in   (bank_err),
      .err_taken(bank_err_grant),
      .out_valid(events.err_valid[ErrSrcMshr]),
      .out_err  (events.err[ErrSrcMshr])
  );

endmodule
