// Assertions for the shared age tick, the orphan flags, the timeout order and the error lane of the read trackers.
module iny_mshr_tick_chk
  import iny_pkg::*;
#(
    parameter int unsigned TickW = 24
) (
    input logic clk,
    input logic rst_n,

    input logic [TickW-1:0] timeout_tick,
    input logic             age_tick,

    input logic [NumRdTrk-1:0] busy,
    input logic [NumRdTrk-1:0] orphaned,
    input logic                link_active,

    // timeout installs
    input logic     [NumBanks-1:0] install_valid,
    input logic     [NumBanks-1:0] install_ready,
    input install_t                install      [NumBanks],

    // error lane
    input logic       [NumBanks-1:0] bank_err_valid,
    input logic       [NumBanks-1:0] bank_err_taken,
    input logic                      lane_valid,
    input err_class_e                lane_class,
    input cqid_t                     lane_tag
);

  // Registered twice before it reaches the banks.
  localparam int unsigned SettleCycles = 3;

  logic [TickW-1:0] tick_before;
  logic             period_clean;  // TIMEOUT_TICK unchanged since the last tick
  int               since_tick;
  int               zero_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_before  <= '0;
      period_clean <= 1'b0;
      since_tick   <= 0;
      zero_run     <= 0;
    end else begin
      tick_before <= timeout_tick;
      since_tick  <= age_tick ? 1 : since_tick + 1;
      zero_run    <= (timeout_tick == '0) ? zero_run + 1 : 0;
      if (timeout_tick != tick_before) begin
        period_clean <= 1'b0;
      end else if (age_tick) begin
        period_clean <= 1'b1;
      end
    end
  end

  a_tick_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_tick && period_clean && (timeout_tick == tick_before) |-> since_tick == int'(timeout_tick));

  a_tick_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      period_clean && (timeout_tick == tick_before) && (timeout_tick != '0) |-> since_tick <= int'(timeout_tick));

  a_no_tick_when_zero :
  assert property (@(posedge clk) disable iff (!rst_n) zero_run >= int'(SettleCycles) |-> !age_tick);

  a_orphaned_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~busy) == '0);

  // TIMEOUT ORDER IN EACH BANK
  // Reference per CQID: the tick it timed out on, whether its timeout install is still owed and
  // whether its TIMEOUT has still to leave on the error lane. Banks send their timeouts in
  // parallel, so only trackers of one bank are ordered.
  logic [NumRdTrk-1:0] orphaned_before;
  logic [NumRdTrk-1:0] install_owed;
  logic [NumRdTrk-1:0] log_owed;
  int                  tick_count;
  int                  timed_out_tick  [NumRdTrk];

  function automatic logic ahead(int other, int cqid);
    return (other / RdTrkPerBank == cqid / RdTrkPerBank) &&
        ((timed_out_tick[other] < timed_out_tick[cqid]) ||
         ((timed_out_tick[other] == timed_out_tick[cqid]) && (other < cqid)));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphaned_before <= '0;
      install_owed    <= '0;
      log_owed        <= '0;
      tick_count      <= 0;
      for (int cqid = 0; cqid < NumRdTrk; cqid++) timed_out_tick[cqid] <= 0;
    end else begin
      orphaned_before <= orphaned;
      if (age_tick) tick_count <= tick_count + 1;
      for (int cqid = 0; cqid < NumRdTrk; cqid++) begin
        if (orphaned[cqid] && !orphaned_before[cqid]) begin
          install_owed[cqid]   <= 1'b1;
          log_owed[cqid]       <= 1'b1;
          timed_out_tick[cqid] <= tick_count;
        end else if (!busy[cqid]) begin
          install_owed[cqid] <= 1'b0;
          log_owed[cqid]     <= 1'b0;
        end
      end
      for (int b = 0; b < NumBanks; b++) begin
        if (install_valid[b] && install_ready[b] && (install[b].timeout || install[b].aborted)) begin
          install_owed[int'(rd_cqid(bank_t'(b), install[b].rd_trk))] <= 1'b0;
        end
      end
      if (lane_valid && (lane_class == ERR_TIMEOUT)) log_owed[int'(lane_tag)] <= 1'b0;
    end
  end

  logic [NumBanks-1:0] install_out_of_order;
  logic                log_out_of_order;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      install_out_of_order[b] = 1'b0;
      if (install_valid[b] && install_ready[b] && install[b].timeout) begin
        for (int other = 0; other < NumRdTrk; other++) begin
          if (install_owed[other] && ahead(
                  other, int'(rd_cqid(bank_t'(b), install[b].rd_trk))
              )) begin
            install_out_of_order[b] = 1'b1;
          end
        end
      end
    end
    log_out_of_order = 1'b0;
    if (lane_valid && (lane_class == ERR_TIMEOUT)) begin
      for (int other = 0; other < NumRdTrk; other++) begin
        if (log_owed[other] && ahead(other, int'(lane_tag))) log_out_of_order = 1'b1;
      end
    end
  end

  // A timeout install enters its bank only after every timeout of the bank of an earlier tick, and
  // of the same tick with a lower CQID, has entered.
  a_timeout_install_cqid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) install_out_of_order == '0);

  a_timeout_log_cqid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) !log_out_of_order);

  // ERROR LANE
  // Events leave in the order they reached the bank slots, lowest bank first on a tie.
  int bank_wait[NumBanks];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < NumBanks; b++) bank_wait[b] <= 0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        bank_wait[b] <= (bank_err_valid[b] && !bank_err_taken[b]) ? bank_wait[b] + 1 : 0;
      end
    end
  end

  a_err_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      bank_err_taken
  ) && ((bank_err_taken & ~bank_err_valid) == '0) &&
      ((bank_err_valid != '0) == (bank_err_taken != '0)));

  for (genvar b = 0; b < NumBanks; b++) begin : g_err_lane
    a_err_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bank_wait[b] <= int'(NumBanks) - 1);

    for (genvar other = 0; other < NumBanks; other++) begin : g_other
      if (other < b) begin : g_lower
        a_err_new_lowest :
        assert property (@(posedge clk) disable iff (!rst_n)
            bank_err_valid[b] && bank_err_valid[other] && (bank_wait[b] == 0) && (bank_wait[other] == 0) |->
            !bank_err_taken[b]);
      end
      if (other != b) begin : g_older
        a_err_oldest_first :
        assert property (@(posedge clk) disable iff (!rst_n)
            bank_err_valid[b] && bank_err_valid[other] && (bank_wait[other] > bank_wait[b]) |-> !bank_err_taken[b]);
      end
    end
  end

endmodule

bind iny_mshr iny_mshr_tick_chk #(
    .TickW(TickW)
) u_mshr_tick_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .timeout_tick  (csr.ctrl.timeout_tick),
    .age_tick      (age_tick_q),
    .busy          (rt.busy),
    .orphaned      (rt.orphaned),
    .link_active   (csr.link_active),
    .install_valid (rt.install_valid),
    .install_ready (rt.install_ready),
    .install       (rt.install),
    .bank_err_valid(bank_err_valid),
    .bank_err_taken(bank_err_grant),
    .lane_valid    (events.err_valid[ErrSrcMshr]),
    .lane_class    (events.err[ErrSrcMshr].err_class),
    .lane_tag      (events.err[ErrSrcMshr].tag)
);
