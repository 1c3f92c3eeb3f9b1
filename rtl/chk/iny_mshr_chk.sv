// Assertions for one bank slice of the read trackers.
module iny_mshr_chk
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic age_tick,

    input logic [RdTrkPerBank-1:0] busy,
    input logic [RdTrkPerBank-1:0] go_received,
    input logic [RdTrkPerBank-1:0] data_received,
    input logic [RdTrkPerBank-1:0] expect_no_data,
    input logic [RdTrkPerBank-1:0] queued,
    input logic [RdTrkPerBank-1:0] orphaned,
    input logic [RdTrkPerBank-1:0] timeout_due,
    input logic [RdTrkPerBank-1:0] timeout_batch,
    input logic [RdTrkPerBank-1:0] timeout_head,
    input logic                    timeout_load,
    input logic                    timeout_ready,
    input logic                    pick_timeout,
    input logic                    normal_any,
    input logic                    order_stored,
    input rd_trk_t                 order_head,
    input logic [$clog2(RdTrkPerBank+1)-1:0] order_count,
    input logic                    read_timeout_held,
    input logic                    err_valid,

    input logic                                  free_valid,
    input rd_trk_t                               free_idx,
    input logic                                  free_full,
    input logic     [$clog2(RdTrkPerBank+1)-1:0] free_count,
    input logic                                  init_active,
    input logic                                  free_push,
    input rd_trk_t                               free_push_idx,
    input logic                                  alloc_valid,
    input logic                                  alloc_no_data,
    input line_addr_t                            alloc_line,
    input logic                                  retire_valid,
    input rd_trk_t                               retire_idx,
    input logic                                  install_valid,
    input logic                                  install_ready,
    input install_t                              install,

    input logic    [1:0] rsp_valid,
    input rd_trk_t       rsp_idx   [2],
    input logic          data_valid,
    input rd_trk_t       data_idx,

    input logic          fill_rd_valid,
    input rd_trk_t       fill_rd_idx,
    input logic    [1:0] fill_write,
    input logic    [1:0] fill_read,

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
  localparam int unsigned TimeoutTicks = 8;
  localparam int unsigned FillReadBound = 4096;  // far above any data queue wait

  // REFERENCE FLAGS
  // Kept here from the handshakes alone, independent of the tracker flags in the design. A
  // timeout install does not count as the install of the tracker.
  logic [NumTrk-1:0] allocated;
  logic [NumTrk-1:0] req_sent;
  logic [NumTrk-1:0] installed;
  logic [NumTrk-1:0] install_aborted;
  logic [NumTrk-1:0] timeout_sent;
  logic [NumTrk-1:0] go_seen;
  logic [NumTrk-1:0] data_seen;
  logic [NumTrk-1:0] no_data;
  logic [NumTrk-1:0] picked;
  logic [NumTrk-1:0] listed;  // index sits in the free list
  logic [NumTrk-1:0] fill_owed;  // fill entry written and not yet read by its install
  logic [NumTrk-1:0] fill_retired;  // owed by an install that has already retired
  logic [NumTrk-1:0] go_now;
  logic [NumTrk-1:0] data_now;
  logic [NumTrk-1:0] waiting;
  logic [NumTrk-1:0] orphaned_before;
  logic [NumTrk-1:0] eighth_tick;  // this tick is the eighth one waited
  logic [NumTrk-1:0] eighth_tick_before;
  int                ticks_waited                                                     [NumTrk];
  int                tick_count;
  int                timeout_tick                                                     [NumTrk];
  logic [NumTrk-1:0] timeout_owed;  // timed out, neither its timeout install nor an abort taken
  logic [NumTrk-1:0] timeout_ahead;  // owed and due before the timeout install being taken
  int                fill_wait                                                        [NumTrk];
  logic              install_taken;
  logic              normal_taken;
  logic              timeout_taken;

  assign install_taken = install_valid && install_ready;
  assign normal_taken  = install_taken && !install.timeout;
  assign timeout_taken = install_taken && install.timeout;

  // messages applied in this cycle already end the wait
  always_comb begin
    go_now   = go_seen;
    data_now = data_seen | no_data;
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane]) go_now[rsp_idx[lane]] = 1'b1;
    end
    if (data_valid) data_now[data_idx] = 1'b1;
  end

  assign waiting = allocated & ~orphaned & ~(go_now & data_now) & ~picked & {NumTrk{!abort}};

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      eighth_tick[i] = age_tick && waiting[i] && (ticks_waited[i] == TimeoutTicks - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eighth_tick_before <= '0;
    end else begin
      eighth_tick_before <= eighth_tick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated       <= '0;
      req_sent        <= '0;
      installed       <= '0;
      install_aborted <= '0;
      timeout_sent    <= '0;
      go_seen         <= '0;
      data_seen       <= '0;
      no_data         <= '0;
      picked          <= '0;
      listed          <= '0;
      fill_owed       <= '0;
      fill_retired    <= '0;
      orphaned_before <= '0;
      timeout_owed    <= '0;
      tick_count      <= 0;
      for (int i = 0; i < NumTrk; i++) ticks_waited[i] <= 0;
      for (int i = 0; i < NumTrk; i++) timeout_tick[i] <= 0;
      for (int i = 0; i < NumTrk; i++) fill_wait[i] <= 0;
    end else begin
      orphaned_before <= orphaned;
      if (age_tick) tick_count <= tick_count + 1;
      for (int i = 0; i < NumTrk; i++) begin
        if (age_tick && waiting[i]) ticks_waited[i] <= ticks_waited[i] + 1;
        if (eighth_tick[i]) begin
          timeout_owed[i] <= 1'b1;
          timeout_tick[i] <= tick_count;
        end
      end
      if (install_taken && (install.timeout || install.aborted)) begin
        timeout_owed[install.rd_trk] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (rsp_valid[lane]) go_seen[rsp_idx[lane]] <= 1'b1;
      end
      if (data_valid) begin
        data_seen[data_idx] <= 1'b1;
        fill_owed[data_idx] <= 1'b1;
      end
      for (int i = 0; i < NumTrk; i++) begin
        fill_wait[i] <= fill_retired[i] ? fill_wait[i] + 1 : 0;
      end
      if (fill_rd_valid) begin
        fill_owed[fill_rd_idx]    <= 1'b0;
        fill_retired[fill_rd_idx] <= 1'b0;
      end
      if (install_pick) picked[install_pick_idx] <= 1'b1;
      if (timeout_taken) begin
        picked[install.rd_trk]       <= 1'b0;
        timeout_sent[install.rd_trk] <= 1'b1;
      end
      if (normal_taken) begin
        installed[install.rd_trk]       <= 1'b1;
        install_aborted[install.rd_trk] <= install.aborted;
      end
      if (free_push) listed[free_push_idx] <= 1'b1;
      if (alloc_valid) begin
        allocated[free_idx]    <= 1'b1;
        req_sent[free_idx]     <= 1'b0;
        installed[free_idx]    <= 1'b0;
        timeout_sent[free_idx] <= 1'b0;
        go_seen[free_idx]      <= 1'b0;
        data_seen[free_idx]    <= 1'b0;
        no_data[free_idx]      <= alloc_no_data;
        picked[free_idx]       <= 1'b0;
        listed[free_idx]       <= 1'b0;
        ticks_waited[free_idx] <= 0;
        timeout_owed[free_idx] <= 1'b0;
      end
      // An install aborted here, or at its S3 after link-down, never reads the fill entry.
      if (retire_valid) begin
        allocated[retire_idx] <= 1'b0;
        if (abort || install_aborted[retire_idx]) begin
          fill_owed[retire_idx] <= 1'b0;
        end else begin
          fill_retired[retire_idx] <= fill_owed[retire_idx];
        end
      end
      if (req_valid && req_ready) req_sent[req.cqid[RdTrkW-1:0]] <= 1'b1;
    end
  end

  // ALLOCATION AND RETIREMENT
  a_alloc_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_valid);

  a_free_idx_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> !busy[free_idx] && !allocated[free_idx]);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> allocated[retire_idx] && busy[retire_idx]);

  // A timeout install never retires its tracker.
  a_retire_after_install :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> installed[retire_idx]);

  // Each CQID goes back to the free list exactly once per allocation.
  a_free_push_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> !listed[free_push_idx]);

  a_alloc_listed :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> listed[free_idx]);

  a_retire_not_listed :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !listed[retire_idx]);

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
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> busy[install.rd_trk] && allocated[install.rd_trk]);

  a_install_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && !install.aborted && !install.timeout |-> go_received[install.rd_trk] &&
      (data_received[install.rd_trk] || expect_no_data[install.rd_trk]));

  a_install_once :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !installed[install.rd_trk]);

  a_install_stable :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid && !install_ready |=> install_valid && $stable(
      install
  ));

  a_install_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n) install_pick |-> read_free);

  // GO and data applied in the pick cycle count as received
  a_install_pick_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_pick && !abort && !timeout_due[install_pick_idx] |-> busy[install_pick_idx] &&
      !queued[install_pick_idx] &&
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

  // TIMEOUTS AND ORPHANS
  a_orphaned_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~busy) == '0);

  a_orphaned_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (orphaned & ~allocated) == '0);

  a_timeout_due_orphaned :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout_due & ~orphaned) == '0);

  a_timeout_install_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.timeout |-> orphaned[install.rd_trk] && !timeout_sent[install.rd_trk]);

  a_timeout_install_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.timeout |-> !install.aborted && !install.orphan && !install.poison &&
      (install.go_state == GO_ERR));

  // The late install of an orphan comes after its timeout install and answers nothing.
  a_orphan_install_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.orphan |-> orphaned[install.rd_trk] && timeout_sent[install.rd_trk]);

  a_late_install_is_orphan :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && !install.timeout && !install.aborted && orphaned[install.rd_trk] |-> install.orphan);

  // Recovery may abort an orphan whose timeout install had not gone out, and then answers it.
  a_orphan_answered_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.aborted && orphaned[install.rd_trk] |->
      (install.orphan == timeout_sent[install.rd_trk]));

  a_orphan_retire_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && orphaned[retire_idx] |-> timeout_sent[retire_idx] || install_aborted[retire_idx]);

  // TIMEOUT ORDER
  // Of the timeouts still owed, those of earlier ticks and the lower indices of the same tick go
  // first.
  always_comb begin
    for (int j = 0; j < NumTrk; j++) begin
      timeout_ahead[j] = timeout_owed[j] && (rd_trk_t'(j) != install.rd_trk) &&
          ((timeout_tick[j] < timeout_tick[install.rd_trk]) ||
           ((timeout_tick[j] == timeout_tick[install.rd_trk]) && (rd_trk_t'(j) < install.rd_trk)));
    end
  end

  a_timeout_install_lowest :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      timeout_taken |-> timeout_owed[install.rd_trk] && (timeout_ahead == '0));

  a_timeout_head_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_head == (timeout_batch & ~(timeout_batch - 1'b1)));

  a_timeout_batch_due :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout_batch & ~timeout_due) == '0);

  a_timeout_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) timeout_load |-> (timeout_batch == '0));

  a_timeout_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      install_pick && timeout_due[install_pick_idx] |-> pick_timeout && timeout_head[install_pick_idx]);

  // Timeout and normal installs alternate while both are ready.
  logic last_pick_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_pick_timeout <= 1'b1;
    end else if (install_pick) begin
      last_pick_timeout <= pick_timeout;
    end
  end

  a_timeout_after_normal :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      install_pick && pick_timeout && normal_any |-> !last_pick_timeout);

  a_normal_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      install_pick && !pick_timeout && timeout_ready |-> last_pick_timeout);

  a_timeout_pick_waits :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (timeout_ready || normal_any) && read_free |-> install_pick);

  // A timeout install in the read stage never waits for the error slot.
  a_timeout_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) read_timeout_held |-> !err_valid);

  for (genvar i = 0; i < NumTrk; i++) begin : g_age
    a_timeout_on_eighth_tick :
    assert property (@(posedge clk) disable iff (!rst_n) eighth_tick[i] |=> orphaned[i]);

    a_timeout_not_early :
    assert property (@(posedge clk) disable iff (!rst_n) orphaned[i] && !orphaned_before[i] |-> eighth_tick_before[i]);

    a_orphaned_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        orphaned[i] && !(retire_valid && (retire_idx == rd_trk_t'(i))) |=> orphaned[i]);
  end

  // FILL ORDER
  // Kept from the handshakes: a fill is ready for its normal install once complete, with no timeout
  // install owed or in flight. Its place is the cycle it became ready, then GO lane 0, GO lane 1,
  // H2D Data, and last a fill that waited for its timeout install to be taken.
  localparam int unsigned FillPickBound = 4096;  // far above any install wait

  longint            cycle;
  logic [NumTrk-1:0] fill_ready;
  longint            fill_place                                                      [NumTrk];
  logic [NumTrk-1:0] ready_now;  // made ready by a GO or data of this cycle
  longint            place_now                                                       [NumTrk];
  logic [NumTrk-1:0] fill_candidate;
  longint            candidate_place                                                 [NumTrk];
  logic [NumTrk-1:0] older_candidate;
  logic              fill_pick;
  logic              rejoin;
  int                ready_wait                                                      [NumTrk];

  assign fill_pick = install_pick && !pick_timeout && !abort;
  assign rejoin = timeout_taken && go_now[install.rd_trk] && data_now[install.rd_trk];

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      ready_now[i] = allocated[i] && go_now[i] && data_now[i] && !(go_seen[i] && (data_seen[i] || no_data[i])) &&
          !timeout_owed[i] && !picked[i] && !abort;
      if (rsp_valid[0] && (rsp_idx[0] == rd_trk_t'(i))) begin
        place_now[i] = 4 * cycle;
      end else if (rsp_valid[1] && (rsp_idx[1] == rd_trk_t'(i))) begin
        place_now[i] = 4 * cycle + 1;
      end else begin
        place_now[i] = 4 * cycle + 2;
      end
      fill_candidate[i]  = fill_ready[i] || ready_now[i];
      candidate_place[i] = fill_ready[i] ? fill_place[i] : place_now[i];
    end
    for (int i = 0; i < NumTrk; i++) begin
      older_candidate[i] = fill_candidate[i] && (candidate_place[i] < candidate_place[install_pick_idx]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      fill_ready <= '0;
      for (int i = 0; i < NumTrk; i++) ready_wait[i] <= 0;
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        ready_wait[i] <= fill_ready[i] ? ready_wait[i] + 1 : 0;
        if (ready_now[i]) begin
          fill_ready[i] <= 1'b1;
          fill_place[i] <= place_now[i];
        end
      end
      if (rejoin) begin
        fill_ready[install.rd_trk] <= 1'b1;
        fill_place[install.rd_trk] <= 4 * cycle + 3;
      end
      if (fill_pick) fill_ready[install_pick_idx] <= 1'b0;
    end
  end

  a_fill_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_pick |-> fill_candidate[install_pick_idx]);

  a_fill_pick_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) fill_pick |-> (older_candidate == '0));

  a_fill_order_count :
  assert property (@(posedge clk) disable iff (!rst_n || abort) int'(order_count) == $countones(fill_ready));

  a_fill_order_head :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      order_stored |-> fill_ready[order_head] && busy[order_head] && !queued[order_head] &&
      !timeout_due[order_head] && go_received[order_head] &&
      (data_received[order_head] || expect_no_data[order_head]));

  a_fill_order_empty_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort && $past(abort) |-> !order_stored);

  for (genvar i = 0; i < NumTrk; i++) begin : g_order
    a_fill_picked_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) ready_wait[i] < int'(FillPickBound));
  end

  // FILL BUFFER
  // An entry written by H2D Data is owed to its install until the data bank has read it.
  a_fill_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> !fill_owed[data_idx]);

  // A reused tracker may be allocated before the read, but has not sent its request yet.
  a_fill_read_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_rd_valid |-> fill_owed[fill_rd_idx] && !(allocated[fill_rd_idx] && req_sent[fill_rd_idx]));

  // Every install that retired owing a read gets it, or the next request of its tracker waits forever.
  for (genvar i = 0; i < NumTrk; i++) begin : g_fill
    a_fill_read_comes :
    assert property (@(posedge clk) disable iff (!rst_n) fill_wait[i] < int'(FillReadBound));
  end

  a_req_after_fill_read :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !fill_owed[req.cqid[RdTrkW-1:0]]);

  a_fill_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_write != '0) |-> data_valid && $onehot(fill_write));

  a_fill_write_on_data :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> (fill_write != '0));

  a_fill_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) (fill_write & fill_read) == '0);

  a_fill_read_issued :
  assert property (@(posedge clk) disable iff (!rst_n) fill_rd_valid |=> $onehot(fill_read));

  // D2H REQUEST
  line_addr_t allocated_line[NumTrk];

  always_ff @(posedge clk) begin
    if (alloc_valid) allocated_line[free_idx] <= alloc_line;
  end

  a_req_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (req.line == allocated_line[req.cqid[RdTrkW-1:0]]));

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
    .age_tick        (age_tick),
    .busy            (busy_q),
    .go_received     (go_q),
    .data_received   (data_q),
    .expect_no_data  (no_data_q),
    .queued          (queued_q),
    .orphaned        (orphaned_q),
    .timeout_due     (timeout_due_q),
    .timeout_batch   (u_pick.timeout_batch_q),
    .timeout_head    (u_pick.timeout_head_q),
    .timeout_load    (u_pick.timeout_load),
    .timeout_ready   (u_pick.timeout_ready),
    .pick_timeout    (pick_timeout),
    .normal_any      (u_pick.normal_any),
    .order_stored    (u_pick.order_stored),
    .order_head      (u_pick.order_head),
    .order_count     (u_pick.order_count),
    .read_timeout_held(read_valid && read_timeout),
    .err_valid       (err_valid),
    .free_valid      (free_valid),
    .free_idx        (free_idx),
    .free_full       (free_full),
    .free_count      (free_count),
    .init_active     (init_active),
    .free_push       (free_push),
    .free_push_idx   (free_push_idx),
    .alloc_valid     (alloc_valid),
    .alloc_no_data   (alloc.opcode == D2H_RD_OWN_NO_DATA),
    .alloc_line      (alloc.line),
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
    .fill_rd_idx     (fill_rd_idx),
    .fill_write      ({u_fill.g_fill_copy[1].write_here, u_fill.g_fill_copy[0].write_here}),
    .fill_read       ({u_fill.g_fill_copy[1].read_here, u_fill.g_fill_copy[0].read_here}),
    .req_valid       (req_valid),
    .req_ready       (req_ready),
    .req             (req),
    .req_queue_full  (u_req.req_queue_full),
    .req_count       (u_req.req_count),
    .install_pick    (install_pick),
    .install_pick_idx(install_pick_idx),
    .read_free       (read_free)
);
