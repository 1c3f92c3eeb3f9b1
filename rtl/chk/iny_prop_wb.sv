// Bogus and write CQID properties of the write trackers, seen from their interfaces.
module iny_prop_wb
  import iny_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       link_active,
    input logic        [NumWrTrk-1:0] alloc_hit,
    input logic        [NumBanks-1:0] snoop_valid,
    input wr_trk_t                    snoop_idx      [NumBanks],
    input logic        [NumBanks-1:0] snoop_take_data,
    input logic        [NumWrTrk-1:0] retiring,
    input logic        [         1:0] rsp_valid,
    input wr_trk_t                    rsp_idx        [       2],
    input wr_cqid_t                   rsp_cqid       [       2],
    input logic                       bind_valid,
    input wr_trk_t                    bind_idx,
    input h2d_rsp_op_e                rsp_opcode     [       2],
    input go_state_e                  rsp_go_state   [       2],
    input uqid_t                      rsp_uqid       [       2],
    input logic                       req_valid,
    input d2h_req_op_e                req_opcode,
    input cqid_t                      req_cqid,
    input logic                       req_ready,
    input logic                       wr_data_valid,
    input uqid_t                      wr_data_uqid,
    input logic                       wr_data_bogus,
    input logic                       wr_data_ready
);

  typedef logic [NumWrTrk-1:0] trk_vec_t;
  typedef logic [NumWrCqid-1:0] cqid_vec_t;

  typedef struct packed {
    logic legal;
    logic pull;
    logic last;
    logic pulled;
    logic ext;
  } host_step_t;

  // The answers a write CQID may still get, and which of them is its last. GO_WritePull_Drop is an answer
  // of CleanEvict alone, and on any other request it leaves the CQID open.
  function automatic host_step_t host_step(d2h_req_op_e op, logic pulled, logic ext,
                                           h2d_rsp_op_e msg, go_state_e go_state);
    host_step_t step;
    logic weak_op;
    step = '0;
    step.pulled = pulled;
    step.ext = ext;
    weak_op = (op == D2H_WO_WR_INV) || (op == D2H_WO_WR_INV_F);
    unique case (op)
      D2H_DIRTY_EVICT, D2H_ITOM_WR: begin
        step.legal = (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL);
        step.pull  = step.legal;
        step.last  = step.legal;
      end
      D2H_CLEAN_EVICT: begin
        step.legal = (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_WRITE_PULL_DROP);
        step.pull  = (msg == H2D_GO_WRITE_PULL);
        step.last  = step.legal;
      end
      D2H_CLEAN_EVICT_NO_DATA: begin
        step.legal = (msg == H2D_GO) && (go_state == GO_I);
        step.last  = step.legal;
      end
      D2H_WR_INV: begin
        if (!pulled) begin
          step.legal  = (msg == H2D_WRITE_PULL) || (msg == H2D_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL);
          step.pull = step.legal;
          step.last = step.legal && (msg != H2D_WRITE_PULL);
          step.pulled = step.legal;
        end else begin
          step.legal = (msg == H2D_GO) && ((go_state == GO_I) || (go_state == GO_ERR));
          step.last  = step.legal;
        end
      end
      default: begin
        if (weak_op && !pulled) begin
          step.legal = (msg == H2D_FAST_GO_WRITE_PULL) || (msg == H2D_GO_ERR_WRITE_PULL) ||
              ((msg == H2D_EXT_CMP) && !ext);
          step.pull = step.legal && (msg != H2D_EXT_CMP);
          step.pulled = step.pull;
          step.ext = ext || (step.legal && (msg == H2D_EXT_CMP));
          step.last = (msg == H2D_GO_ERR_WRITE_PULL) || ((msg == H2D_FAST_GO_WRITE_PULL) && ext);
        end else if (weak_op) begin
          step.legal = (msg == H2D_EXT_CMP) && !ext;
          step.ext   = ext || step.legal;
          step.last  = step.legal;
        end
      end
    endcase
    return step;
  endfunction

  // OBSERVED EVENTS
  logic    req_fire;
  wr_cqid_t req_cqid_idx;
  logic    data_fire;

  assign req_fire = req_valid && req_ready;
  assign req_cqid_idx = wr_cqid_t'(req_cqid - cqid_t'(CqidWrBase));
  assign data_fire = wr_data_valid && wr_data_ready;

  // OPEN WRITE CQIDS
  // A message is taken when it is a legal answer of an open CQID. Lane 1 finds its CQID as lane 0 left
  // it, so after the last answer on lane 0 the CQID is closed and a message on lane 1 changes nothing.
  cqid_vec_t         open;
  cqid_vec_t         pulled;
  cqid_vec_t         ext;
  d2h_req_op_e       open_op     [NumWrCqid];
  logic        [1:0] lane_open;
  logic        [1:0] lane_pulled;
  logic        [1:0] lane_ext;
  host_step_t        step        [        2];
  logic        [1:0] take;
  logic        [1:0] take_pull;

  always_comb begin
    lane_open[0] = open[rsp_cqid[0]];
    lane_pulled[0] = pulled[rsp_cqid[0]];
    lane_ext[0] = ext[rsp_cqid[0]];

    step[0] = host_step(open_op[rsp_cqid[0]], lane_pulled[0], lane_ext[0], rsp_opcode[0],
                        rsp_go_state[0]);
    take[0] = rsp_valid[0] && lane_open[0] && step[0].legal;

    if (take[0] && (rsp_cqid[0] == rsp_cqid[1])) begin
      lane_open[1]   = !step[0].last;
      lane_pulled[1] = step[0].pulled;
      lane_ext[1]    = step[0].ext;
    end else begin
      lane_open[1]   = open[rsp_cqid[1]];
      lane_pulled[1] = pulled[rsp_cqid[1]];
      lane_ext[1]    = ext[rsp_cqid[1]];
    end

    step[1] = host_step(open_op[rsp_cqid[1]], lane_pulled[1], lane_ext[1], rsp_opcode[1],
                        rsp_go_state[1]);
    take[1] = rsp_valid[1] && lane_open[1] && step[1].legal;

    for (int lane = 0; lane < 2; lane++) take_pull[lane] = take[lane] && step[lane].pull;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      open   <= '0;
      pulled <= '0;
      ext    <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (take[lane]) begin
          pulled[rsp_cqid[lane]] <= step[lane].pulled;
          ext[rsp_cqid[lane]]    <= step[lane].ext;
          if (step[lane].last) open[rsp_cqid[lane]] <= 1'b0;
        end
      end
      if (req_fire) begin
        open[req_cqid_idx]   <= 1'b1;
        pulled[req_cqid_idx] <= 1'b0;
        ext[req_cqid_idx]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_fire) open_op[req_cqid_idx] <= req_opcode;
  end

  // BOGUS HISTORY
  // A tracker's history holds whether snoop data for its line left after its request was issued. A pull
  // owes that value until the tracker retires. At the retirement the owed pull moves to a retired record
  // with the value of that moment, and stays there until its data leaves, because the tracker can be
  // allocated again and take a new pull before then.
  localparam int unsigned RetiredSlots = 8;  // the output queue holds four messages

  typedef logic [RetiredSlots-1:0] slot_vec_t;

  trk_vec_t  issued;
  trk_vec_t  left;
  trk_vec_t  owed;
  uqid_t     owed_uqid     [    NumWrTrk];
  slot_vec_t retired;
  uqid_t     retired_uqid  [RetiredSlots];
  logic      retired_left  [RetiredSlots];
  trk_vec_t  owed_match;
  slot_vec_t retired_match;
  logic      expect_bogus;
  trk_vec_t  move;
  slot_vec_t move_slot     [    NumWrTrk];
  slot_vec_t retired_taken;
  logic      retired_full;

  always_comb begin
    expect_bogus = 1'b0;
    for (int t = 0; t < NumWrTrk; t++) begin
      owed_match[t] = owed[t] && (owed_uqid[t] == wr_data_uqid);
      if (owed_match[t]) expect_bogus = left[t];
    end
    for (int r = 0; r < RetiredSlots; r++) begin
      retired_match[r] = retired[r] && (retired_uqid[r] == wr_data_uqid);
      if (retired_match[r]) expect_bogus = retired_left[r];
    end
  end

  // Retiring trackers whose pull is still owed take the lowest free retired slots.
  always_comb begin
    retired_taken = retired & ~(data_fire ? retired_match : '0);
    retired_full  = 1'b0;
    for (int t = 0; t < NumWrTrk; t++) begin
      move[t]      = retiring[t] && owed[t] && !(data_fire && owed_match[t]);
      move_slot[t] = '0;
      if (move[t]) begin
        for (int r = RetiredSlots - 1; r >= 0; r--) begin
          if (!retired_taken[r]) move_slot[t] = slot_vec_t'(1) << r;
        end
        if (move_slot[t] == '0) retired_full = 1'b1;
        retired_taken = retired_taken | move_slot[t];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      issued  <= '0;
      left    <= '0;
      owed    <= '0;
      retired <= '0;
    end else begin
      issued <= issued & ~alloc_hit;
      left   <= left & ~alloc_hit;
      if (bind_valid) issued[bind_idx] <= 1'b1;
      for (int b = 0; b < NumBanks; b++) begin
        if (snoop_valid[b] && snoop_take_data[b] && issued[snoop_idx[b]])
          left[snoop_idx[b]] <= 1'b1;
      end
      retired <= retired_taken;
      owed    <= owed & ~(data_fire ? owed_match : '0) & ~move;
      for (int lane = 0; lane < 2; lane++) begin
        if (take_pull[lane]) owed[rsp_idx[lane]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NumWrTrk; t++) begin
      for (int r = 0; r < RetiredSlots; r++) begin
        if (move_slot[t][r]) begin
          retired_uqid[r] <= owed_uqid[t];
          retired_left[r] <= left[t];
        end
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (take_pull[lane]) owed_uqid[rsp_idx[lane]] <= rsp_uqid[lane];
    end
  end

  // PROPERTIES
  p_wr_cqid_once :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) req_fire |-> !open[req_cqid_idx]);

  p_wr_cqid_range :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   req_fire |-> (req_cqid >= cqid_t'(CqidWrBase)) && (req_cqid < cqid_t'(CqidWrBase + NumWrCqid)));

  p_bogus_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) data_fire && $onehot(
      {retired_match, owed_match}
  ) |-> wr_data_bogus == expect_bogus);

  p_bogus_only_on_pull :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   data_fire && (owed_match == '0) && (retired_match == '0) |-> !wr_data_bogus);

  p_retired_room :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) !retired_full);

endmodule

bind iny_wb iny_prop_wb u_prop_wb (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_active    (csr.link_active),
    .alloc_hit      (alloc_hit),
    .snoop_valid    (wt.snoop_valid),
    .snoop_idx      (wt.snoop_idx),
    .snoop_take_data(wt.snoop_take_data),
    .retiring       (wt.retiring),
    .rsp_valid      (h2d_wt.rsp_valid),
    .rsp_idx        (h2d_wt.rsp_idx),
    .rsp_cqid       (h2d_wt.rsp_cqid),
    .bind_valid     (h2d_wt.bind_valid),
    .bind_idx       (h2d_wt.bind_idx),
    .rsp_opcode     (h2d_wt.rsp_opcode),
    .rsp_go_state   (h2d_wt.rsp_go_state),
    .rsp_uqid       (h2d_wt.rsp_uqid),
    .req_valid      (d2h.req_valid[ReqSrcWb]),
    .req_opcode     (d2h.req[ReqSrcWb].opcode),
    .req_cqid       (d2h.req[ReqSrcWb].cqid),
    .req_ready      (d2h.req_ready[ReqSrcWb]),
    .wr_data_valid  (d2h.wr_data_valid),
    .wr_data_uqid   (d2h.wr_data.uqid),
    .wr_data_bogus  (d2h.wr_data.bogus),
    .wr_data_ready  (d2h.wr_data_ready)
);
