// Assertions for the AXI port unit.
module iny_axi_in_chk
  import iny_pkg::*;
#(
    parameter int unsigned LaneDepth = 4,
    parameter int unsigned WalkParamW = 10 + AxiLenW + 5,  // beat walk: offset, len, size, burst type
    parameter int unsigned CompleteBurstMax = 16,
    localparam int unsigned BeatOffsetW = 10,  // beat walk offset, address bits [9:0]
    localparam int unsigned WeakQueuedW = $clog2(NumBanks * LaneDepth + 1),
    localparam int unsigned ArrivedW = $clog2(CompleteBurstMax + 1)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ports_open,
    input logic                          link_active,
    input logic                          link_down,
    input logic                          awvalid,
    input logic                          awready,
    input logic                          wvalid,
    input logic                          wready,
    input logic                          wlast,
    input logic                          arvalid,
    input logic                          arready,
    input axi_id_t                       arid,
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
    input logic                          read_push,
    input bank_t                         read_bank,
    input logic       [    NumBanks-1:0] read_valid,
    input logic       [    NumBanks-1:0] read_take,
    input line_op_t   [    NumBanks-1:0] read_head,
    input line_op_t   [    NumBanks-1:0] read_lane_op,
    input logic                          write_push,
    input logic                          write_fail,
    input logic                          write_seg_valid,
    input logic                          write_seg_ready,
    input bank_t                         write_bank,
    input lop_kind_e                     write_kind,
    input logic       [    NumBanks-1:0] write_queued,
    input logic       [    NumBanks-1:0] write_valid,
    input logic       [    NumBanks-1:0] write_take,
    input line_op_t   [    NumBanks-1:0] write_head,
    input line_op_t   [    NumBanks-1:0] write_lane_op,
    input logic                          weak_issue,
    input logic                          weak_token_valid,
    input bank_t                         weak_token_bank,
    input logic                          weak_pending,
    input logic                          weak_orphaned,
    input logic                          weak_issue_q,
    input logic       [ WeakQueuedW-1:0] weak_queued,
    input logic                          write_ordered,
    input logic                          beat_burst_last,
    input logic                          w_fire,
    input logic                          w_flush,
    input logic                          beat_line_last,
    input logic       [ BeatOffsetW-1:0] beat_offset,
    input logic       [             2:0] beat_size,
    input line_strb_t                    beat_lanes,
    input line_strb_t                    wstrb,
    input logic                          wbuf_data_we,
    input line_data_t                    wbuf_data_mask,
    input logic                          wbuf_strb_we,
    input line_strb_t                    wbuf_strb_data,
    input logic                          wbuf_rd_valid,
    input logic                          wbuf_rd_release,
    input wbuf_idx_t                     wbuf_rd_idx,
    input logic                          wbuf_free_valid,
    input wbuf_idx_t                     wbuf_free_idx,
    input logic                          drop_valid,
    input wbuf_idx_t                     drop_idx,
    input logic       [   WbufDepth-1:0] free_vec,
    input logic                          rdret_valid,
    input rob_slot_t                     rdret_slot,
    input logic       [    RobDepth-1:0] rob_filled,
    input logic       [    RobDepth-1:0] slot_free,
    input logic       [          RobW:0] rob_used,
    input logic                          walk_take,
    input logic                          walk_first,
    input axi_id_t                       walk_id,
    input rob_slot_t                     walk_slot,
    input burst_lines_t                  walk_left,
    input logic                          walk_counted,
    input logic                          r_load,
    input axi_id_t                       r_load_id,
    input logic                          r_active,
    input axi_id_t                       r_id,
    input logic       [ (1<<AxiIdW)-1:0] r_select,
    input rob_slot_t                     r_slot,
    input logic                          count_valid,
    input rob_slot_t                     count_first,
    input logic       [    ArrivedW-1:0] burst_arrived   [RobDepth],
    input logic       [    ArrivedW-1:0] burst_lines     [RobDepth],
    input logic       [ (1<<AxiIdW)-1:0] head_counted,
    input logic       [ (1<<AxiIdW)-1:0] head_complete,
    input rob_slot_t                     id_head         [1<<AxiIdW],
    input logic       [ (1<<AxiIdW)-1:0] id_busy,
    input logic       [ (1<<AxiIdW)-1:0] head_filled,
    input logic       [  WalkParamW-1:0] walk_param,
    input logic       [  WalkParamW-1:0] r_load_param,
    input logic                          open_go,
    input burst_t                        open_burst,
    input burst_t                        list_head       [1<<AxiIdW],
    input logic       [ (1<<AxiIdW)-1:0] list_busy,
    input logic       [ (1<<AxiIdW)-1:0] head_done,
    input logic                          done_valid,
    input burst_t                        done_burst,
    input logic       [WrBurstDepth-1:0] burst_done,
    input logic       [WrBurstDepth-1:0] burst_free
);

  localparam int unsigned NumIds = 1 << AxiIdW;
  localparam int unsigned CountW = 32;
  localparam int unsigned FairMax = 16;  // writes taken past one waiting read of the same bank
  localparam int unsigned LaneW = $clog2(LaneDepth + 1);

  typedef logic [CountW-1:0] count_t;

  // HANDSHAKES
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

  // LANE QUEUES
  // Every bank queue counts its ops in and out. A lost op leaves the count above zero with the
  // queue empty, and a duplicated one takes it below zero.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [ LaneW-1:0] read_held;
    logic [ LaneW-1:0] write_held;
    logic [CountW-1:0] writes_past_read;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_held <= '0;
        write_held <= '0;
        writes_past_read <= '0;
      end else begin
        read_held  <= read_held + LaneW'(read_push && (read_bank == bank_t'(b))) - LaneW'(read_take[b]);
        write_held <= write_held + LaneW'(write_push && (write_bank == bank_t'(b))) - LaneW'(write_take[b]);
        if (!read_valid[b] || read_take[b]) writes_past_read <= '0;
        else writes_past_read <= writes_past_read + CountW'(write_take[b]);
      end
    end

    a_read_stable :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[b] && !read_take[b] |=> read_valid[b] && $stable(
        read_head[b]
    ));

    a_write_stable :
    assert property (@(posedge clk) disable iff (!rst_n) write_valid[b] && !write_take[b] |=> write_valid[b] && $stable(
        write_head[b]
    ));

    a_read_count :
    assert property (@(posedge clk) disable iff (!rst_n) (read_held <= LaneW'(LaneDepth)) &&
        (read_valid[b] == (read_held != '0)));

    a_write_count :
    assert property (@(posedge clk) disable iff (!rst_n) (write_held <= LaneW'(LaneDepth)) &&
        (write_queued[b] == (write_held != '0)));

    a_read_kind :
    assert property (@(posedge clk) disable iff (!rst_n) read_valid[b] |-> (read_head[b].kind == LOP_READ) && (bank_of(
        read_head[b].line
    ) == bank_t'(b)));

    a_write_kind :
    assert property (@(posedge clk) disable iff (!rst_n) write_queued[b] |-> (write_head[b].kind != LOP_READ) &&
        (bank_of(
        write_head[b].line
    ) == bank_t'(b)));

    // Writes may wait long for trackers while reads pass, so the bound runs one way only. A read
    // that the bank holds back for its set lets other writes through, hence the margin.
    a_read_fair :
    assert property (@(posedge clk) disable iff (!rst_n) writes_past_read <= CountW'(FairMax));
  end

  // The seg head leaves exactly once, into a queue or failed.
  a_write_leave :
  assert property (@(posedge clk) disable iff (!rst_n) write_seg_valid && write_seg_ready |-> write_push ^ write_fail);

  a_write_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) (write_push || write_fail) |-> write_seg_valid &&
      write_seg_ready);

  // FENCE
  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n) write_push && write_ordered |-> !weak_pending &&
      !weak_issue_q && (weak_queued == '0));

  a_fail_held :
  assert property (@(posedge clk) disable iff (!rst_n) write_fail |-> write_ordered && weak_orphaned && (weak_pending ||
      weak_issue_q || (weak_queued != '0)));

  // WEAK TOKEN
  logic [NumBanks-1:0] weak_take;
  logic [WeakQueuedW-1:0] weak_in_queues;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      weak_take[b] = write_take[b] && (write_head[b].kind == LOP_WR_WEAK);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_in_queues <= '0;
    end else begin
      weak_in_queues <= weak_in_queues + WeakQueuedW'(write_push && (write_kind == LOP_WR_WEAK)) -
          WeakQueuedW'(weak_take != '0);
    end
  end

  a_weak_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(weak_take) && (weak_issue == (weak_take != '0)));

  a_weak_count :
  assert property (@(posedge clk) disable iff (!rst_n) weak_queued == weak_in_queues);

  a_weak_token :
  assert property (@(posedge clk) disable iff (!rst_n) weak_token_valid |-> write_queued[weak_token_bank] &&
      (write_head[weak_token_bank].kind == LOP_WR_WEAK));

  for (genvar b = 0; b < NumBanks; b++) begin : g_weak_wait
    logic [2:0] passed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        passed <= '0;
      end else if (!write_queued[b] || (write_head[b].kind != LOP_WR_WEAK) || write_valid[b]) begin
        passed <= '0;
      end else if (weak_take != '0) begin
        passed <= passed + 1'b1;
      end
    end

    a_weak_wait :
    assert property (@(posedge clk) disable iff (!rst_n) passed <= 3'(NumBanks - 1));
  end

  // WRITE BUFFER
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_rd_valid && wbuf_rd_release |-> !free_vec[wbuf_rd_idx]);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_free_valid |-> !free_vec[wbuf_free_idx]);

  a_drop_busy :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !free_vec[drop_idx]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    wbuf_rd_valid && wbuf_rd_release && wbuf_free_valid |-> (wbuf_rd_idx != wbuf_free_idx));

  a_drop_once :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> !(wbuf_rd_valid && wbuf_rd_release &&
      (wbuf_rd_idx == drop_idx)) && !(wbuf_free_valid && (wbuf_free_idx == drop_idx)));

  // BEAT LANES
  // The lanes are computed again as a byte range from the beat offset and size, and the kept strobes
  // of each line are merged here independently of the design.
  logic [BeatOffsetW:0] beat_end;
  line_strb_t beat_expected;
  line_strb_t beat_kept;
  line_strb_t line_kept;
  line_data_t kept_mask;

  assign beat_end = {1'b0, beat_offset & ~((BeatOffsetW'(1) << beat_size) - 1'b1)} +
      ((BeatOffsetW + 1)'(1) << beat_size);

  always_comb begin
    for (int i = 0; i < LineBytes; i++) begin
      beat_expected[i] = ({beat_offset[BeatOffsetW-1:LineOffsetW], LineOffsetW'(i)} >= beat_offset) &&
          ({1'b0, beat_offset[BeatOffsetW-1:LineOffsetW], LineOffsetW'(i)} < beat_end);
      kept_mask[i*8+:8] = {8{wstrb[i] && beat_expected[i]}};
    end
  end

  assign beat_kept = wstrb & beat_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_kept <= '0;
    end else if (w_fire) begin
      line_kept <= (beat_line_last || w_flush) ? '0 : (line_kept | beat_kept);
    end
  end

  a_beat_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> beat_lanes == beat_expected);

  a_wbuf_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_data_we |-> w_fire && !w_flush &&
      (wbuf_data_mask == kept_mask));

  a_wbuf_merge :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_strb_we |-> w_fire && beat_line_last && !w_flush &&
      (wbuf_strb_data == (line_kept | beat_kept)));

  // REORDER BUFFER
  a_rob_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_used <= (RobW + 1)'(RobDepth));

  a_rob_used :
  assert property (@(posedge clk) disable iff (!rst_n) (RobW + 1)'(RobDepth) - rob_used == (RobW + 1)'($countones(
      slot_free
  )));

  a_rdret_once :
  assert property (@(posedge clk) disable iff (!rst_n) rdret_valid |-> !rob_filled[rdret_slot] && !slot_free[rdret_slot]);

  // R ORDER PER ID
  // Bursts are numbered per ID at AR accept, at the first line taken by the line walker and at the
  // start of R. The walker follows AR order, so R must start bursts of an ID in walker order.
  count_t ar_count[NumIds];
  count_t walk_count[NumIds];
  count_t r_count[NumIds];
  count_t rlast_count[NumIds];
  count_t slot_burst[RobDepth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < NumIds; id++) begin
        ar_count[id] <= '0;
        walk_count[id] <= '0;
        r_count[id] <= '0;
        rlast_count[id] <= '0;
      end
    end else begin
      if (arvalid && arready) ar_count[arid] <= ar_count[arid] + 1'b1;
      if (walk_take && walk_first) walk_count[walk_id] <= walk_count[walk_id] + 1'b1;
      if (r_load) r_count[r_load_id] <= r_count[r_load_id] + 1'b1;
      if (rvalid && rready && rlast) rlast_count[rid] <= rlast_count[rid] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take && walk_first) slot_burst[walk_slot] <= walk_count[walk_id];
  end

  a_walk_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take && walk_first |-> walk_count[walk_id] < ar_count[
      walk_id]);

  a_r_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) r_load |-> r_count[r_load_id] < walk_count[r_load_id]);

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_load |-> slot_burst[id_head[r_load_id]] == r_count[r_load_id]);

  // The beat walk loaded for R is the one recorded with the first line of the burst.
  logic [WalkParamW-1:0] slot_param[RobDepth];

  always_ff @(posedge clk) begin
    if (walk_take && walk_first) slot_param[walk_slot] <= walk_param;
  end

  a_r_param :
  assert property (@(posedge clk) disable iff (!rst_n) r_load |-> r_load_param == slot_param[id_head[r_load_id]]);

  // CURRENT HEAD COPIES
  a_r_select :
  assert property (@(posedge clk) disable iff (!rst_n) r_select == (NumIds'(1) << r_id));

  a_r_slot :
  assert property (@(posedge clk) disable iff (!rst_n) id_busy[r_id] |-> r_slot == id_head[r_id]);

  // HEAD MIRRORS
  for (genvar id = 0; id < NumIds; id++) begin : g_head
    a_head_filled :
    assert property (@(posedge clk) disable iff (!rst_n) id_busy[id] |-> head_filled[id] == rob_filled[id_head[id]]);

    a_head_done :
    assert property (@(posedge clk) disable iff (!rst_n) list_busy[id] |-> head_done[id] == burst_done[list_head[id]]);
  end

  // COMPLETE BURSTS
  // Each slot records the first slot and the number of its burst. A late line of a long burst
  // whose first slot was freed and reused then counts toward no burst.
  count_t burst_number;
  count_t take_number;
  rob_slot_t walk_head;
  rob_slot_t take_head;
  rob_slot_t fill_head;
  logic fill_own;
  logic [RobDepth-1:0] slot_is_first;
  rob_slot_t slot_head[RobDepth];
  count_t slot_number[RobDepth];
  count_t first_lines[RobDepth];
  count_t burst_ops[RobDepth];
  count_t burst_fills[RobDepth];

  assign take_number = walk_first ? burst_number + 1'b1 : burst_number;
  assign take_head = walk_first ? walk_slot : walk_head;
  assign fill_head = slot_head[rdret_slot];
  assign fill_own = (slot_number[fill_head] == slot_number[rdret_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_number <= '0;
    end else if (walk_take && walk_first) begin
      burst_number <= burst_number + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rdret_valid && fill_own) burst_fills[fill_head] <= burst_fills[fill_head] + 1'b1;
    if (walk_take) begin
      slot_is_first[walk_slot] <= walk_first;
      slot_head[walk_slot] <= take_head;
      slot_number[walk_slot] <= take_number;
      if (walk_first) begin
        walk_head <= walk_slot;
        first_lines[walk_slot] <= count_t'(walk_left);
        burst_ops[walk_slot] <= count_t'(1);
        burst_fills[walk_slot] <= '0;
      end else begin
        burst_ops[walk_head] <= burst_ops[walk_head] + 1'b1;
      end
    end
  end

  // The walker cuts exactly the stored number of lines.
  a_count_ops :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take && walk_counted && !walk_first &&
      (walk_left == burst_lines_t'(1)) |-> burst_ops[walk_head] + 1'b1 == count_t'(burst_lines[walk_head]));

  a_count_busy :
  assert property (@(posedge clk) disable iff (!rst_n) count_valid |-> !slot_free[count_first] &&
      slot_is_first[count_first]);

  for (genvar id = 0; id < NumIds; id++) begin : g_complete
    rob_slot_t head;
    logic at_first;

    assign head = id_head[id];
    assign at_first = id_busy[id] && slot_is_first[head];

    a_head_counted :
    assert property (@(posedge clk) disable iff (!rst_n) at_first |-> head_counted[id] == ((first_lines[head] > 1) &&
        (first_lines[head] <= count_t'(CompleteBurstMax))));

    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) at_first && head_counted[id] |-> (burst_arrived[head] <=
        burst_lines[head]) && (count_t'(burst_lines[head]) == first_lines[head]));

    a_complete_tracks :
    assert property (@(posedge clk) disable iff (!rst_n) at_first && head_counted[id] |-> head_complete[id] == (
        burst_arrived[head] == burst_lines[head]));

    a_complete_filled :
    assert property (@(posedge clk) disable iff (!rst_n) at_first && head_counted[id] && head_complete[id] |->
        burst_fills[head] == first_lines[head]);
  end

  // A counted burst never meets an empty slot once R has started it.
  a_counted_filled :
  assert property (@(posedge clk) disable iff (!rst_n) r_active && id_busy[r_id] && head_counted[r_id] |-> head_filled[
      r_id]);

  a_rlast_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready && rlast |-> rlast_count[rid] < r_count[rid]);

  // RECOVERY
  // Link-downs are counted, and every burst keeps the count seen at its address handshake, in AR
  // order through the line walker to its reorder slots and in AW order to its burst slot. An op
  // whose burst saw an older count must reach its bank marked to fail.
  localparam int unsigned SeqW = 3;  // above the AR and AW queue depths plus the walkers

  count_t downs;
  count_t ar_downs[1<<SeqW];
  count_t aw_downs[1<<SeqW];
  count_t walk_downs;
  count_t slot_downs[RobDepth];
  count_t burst_downs[WrBurstDepth];
  logic [SeqW-1:0] ar_seq;
  logic [SeqW-1:0] walk_seq;
  logic [SeqW-1:0] aw_seq;
  logic [SeqW-1:0] open_seq;
  count_t first_downs;

  assign first_downs = ar_downs[walk_seq];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      downs <= '0;
      ar_seq <= '0;
      walk_seq <= '0;
      aw_seq <= '0;
      open_seq <= '0;
    end else begin
      if (link_down) downs <= downs + 1'b1;
      if (arvalid && arready) ar_seq <= ar_seq + 1'b1;
      if (walk_take && walk_first) walk_seq <= walk_seq + 1'b1;
      if (awvalid && awready) aw_seq <= aw_seq + 1'b1;
      if (open_go) open_seq <= open_seq + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (arvalid && arready) ar_downs[ar_seq] <= downs;
    if (awvalid && awready) aw_downs[aw_seq] <= downs;
    if (walk_take && walk_first) walk_downs <= first_downs;
    if (walk_take) slot_downs[walk_slot] <= walk_first ? first_downs : walk_downs;
    if (open_go) burst_downs[open_burst] <= aw_downs[open_seq];
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_stale
    a_stale_read_fails :
    assert property (@(posedge clk) disable iff (!rst_n) read_take[b] && link_active &&
        (slot_downs[read_head[b].rob_slot] != downs) |-> read_lane_op[b].inactive);

    a_fresh_read_kept :
    assert property (@(posedge clk) disable iff (!rst_n) read_take[b] &&
        (slot_downs[read_head[b].rob_slot] == downs) |-> read_lane_op[b].inactive == read_head[b].inactive);

    a_stale_write_fails :
    assert property (@(posedge clk) disable iff (!rst_n) write_take[b] && link_active &&
        (burst_downs[write_head[b].burst] != downs) |-> write_lane_op[b].inactive);

    a_fresh_write_kept :
    assert property (@(posedge clk) disable iff (!rst_n) write_take[b] &&
        (burst_downs[write_head[b].burst] == downs) |-> write_lane_op[b].inactive == write_head[b].inactive);
  end

  // BURSTS
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !burst_done[done_burst] && !burst_free[done_burst]);

endmodule

bind iny_axi_in iny_axi_in_chk #(
    .LaneDepth(LaneDepth),
    .CompleteBurstMax(CompleteBurstMax)
) u_axi_in_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ports_open      (csr.ports_open),
    .link_active     (csr.link_active),
    .link_down       (csr.link_down),
    .awvalid         (awvalid),
    .awready         (awready),
    .wvalid          (wvalid),
    .wready          (wready),
    .wlast           (wlast),
    .arvalid         (arvalid),
    .arready         (arready),
    .arid            (arid),
    .rvalid          (rvalid),
    .rready          (rready),
    .rid             (rid),
    .rdata           (rdata),
    .rresp           (rresp),
    .rlast           (rlast),
    .bvalid          (bvalid),
    .bready          (bready),
    .bid             (bid),
    .bresp           (bresp),
    .read_push       (read_valid && read_ready),
    .read_bank       (u_lanes.read_bank),
    .read_valid      (u_lanes.read_queue_valid),
    .read_take       (u_lanes.read_take),
    .read_head       (u_lanes.read_head),
    .read_lane_op    (read_lane_op),
    .write_push      (u_lanes.write_push),
    .write_fail      (u_lanes.write_fail),
    .write_seg_valid (write_valid),
    .write_seg_ready (write_ready),
    .write_bank      (u_lanes.write_bank),
    .write_kind      (u_lanes.write_kind),
    .write_queued    (u_lanes.write_queue_valid),
    .write_valid     (write_lane_valid),
    .write_take      (u_lanes.write_take),
    .write_head      (u_lanes.write_head),
    .write_lane_op   (write_lane_op),
    .weak_issue      (ord.weak_issue[Port]),
    .weak_token_valid(u_lanes.weak_token_valid),
    .weak_token_bank (u_lanes.weak_token_bank),
    .weak_pending    (ord.weak_pending[Port]),
    .weak_orphaned   (ord.weak_orphaned[Port]),
    .weak_issue_q    (u_lanes.weak_issue_q),
    .weak_queued     (u_lanes.weak_queued),
    .write_ordered   (u_lanes.write_ordered),
    .beat_burst_last (u_wr.beat_burst_last),
    .w_fire          (u_wr.w_fire),
    .w_flush         (u_wr.flush_class),
    .beat_line_last  (u_wr.beat_line_last),
    .beat_offset     (u_wr.u_beat.offset),
    .beat_size       (u_wr.u_beat.size),
    .beat_lanes      (u_wr.beat_lanes),
    .wstrb           (wstrb),
    .wbuf_data_we    (u_wr.u_wbuf_data.wr_en),
    .wbuf_data_mask  (u_wr.u_wbuf_data.wr_mask),
    .wbuf_strb_we    (u_wr.u_wbuf_strb.wr_en),
    .wbuf_strb_data  (u_wr.u_wbuf_strb.wr_data),
    .wbuf_rd_valid   (wbuf.rd_valid[Port]),
    .wbuf_rd_release (wbuf.rd_release[Port]),
    .wbuf_rd_idx     (wbuf.rd_idx[Port]),
    .wbuf_free_valid (wbuf.free_valid[Port]),
    .wbuf_free_idx   (wbuf.free_idx[Port]),
    .drop_valid      (drop_valid),
    .drop_idx        (drop_idx),
    .free_vec        (u_wr.free_vec),
    .rdret_valid     (rdret.valid[Port]),
    .rdret_slot      (rdret.slot[Port]),
    .rob_filled      (u_rd.rob_filled),
    .slot_free       (u_rd.slot_free),
    .rob_used        (u_rd.rob_used),
    .walk_take       (u_rd.issue_take),
    .walk_first      (u_rd.walk_first),
    .walk_id         (u_rd.walk_id),
    .walk_slot       (u_rd.slot_pick),
    .walk_left       (u_rd.walk_left),
    .walk_counted    (u_rd.walk_counted),
    .r_load          (u_rd.beat_load),
    .r_load_id       (u_rd.grant_id),
    .r_active        (u_rd.beat_active),
    .r_id            (u_rd.cur_id),
    .r_select        (u_rd.cur_select),
    .r_slot          (u_rd.cur_slot),
    .count_valid     (u_rd.count_valid),
    .count_first     (u_rd.count_first),
    .burst_arrived   (u_rd.burst_arrived),
    .burst_lines     (u_rd.burst_lines),
    .head_counted    (u_rd.head_counted),
    .head_complete   (u_rd.head_complete),
    .id_head         (u_rd.id_head),
    .id_busy         (u_rd.id_busy),
    .head_filled     (u_rd.head_filled),
    .walk_param      (u_rd.walk_param),
    .r_load_param    (u_rd.grant_param),
    .open_go         (u_wr.open_go),
    .open_burst      (u_wr.burst_alloc),
    .list_head       (u_wr.list_head),
    .list_busy       (u_wr.list_busy),
    .head_done       (u_wr.head_done),
    .done_valid      (ord.done_valid[Port]),
    .done_burst      (ord.done_burst[Port]),
    .burst_done      (u_wr.burst_done),
    .burst_free      (u_wr.burst_free)
);
