// Write side of one AXI port: AW queue, write buffer with strobe merge, line operations and B.
module iny_axi_in_wr
  import iny_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ports_open,
    input  logic                       link_active,
    input  logic                       link_down,
    input  logic                       awvalid,
    output logic                       awready,
    input  axi_id_t                    awid,
    input  logic         [  AddrW-1:0] awaddr,
    input  logic         [AxiLenW-1:0] awlen,
    input  logic         [        2:0] awsize,
    input  logic         [        1:0] awburst,
    input  logic         [        1:0] awuser,
    input  logic                       wvalid,
    output logic                       wready,
    input  line_data_t                 wdata,
    input  line_strb_t                 wstrb,
    output logic                       bvalid,
    input  logic                       bready,
    output axi_id_t                    bid,
    output logic         [        1:0] bresp,
    input  logic                       wbuf_rd_valid,
    input  wbuf_idx_t                  wbuf_rd_idx,
    input  logic                       wbuf_rd_release,
    output line_data_t                 wbuf_rd_data,
    output line_strb_t                 wbuf_rd_strb,
    input  logic                       wbuf_free_valid,
    input  wbuf_idx_t                  wbuf_free_idx,
    input  logic                       drop_valid,
    input  wbuf_idx_t                  drop_idx,
    output logic                       open_valid,
    output burst_t                     open_burst,
    output burst_lines_t               open_lines,
    input  logic                       done_valid,
    input  burst_t                     done_burst,
    input  logic                       done_error,
    output logic                       seg_valid,
    input  logic                       seg_ready,
    output line_addr_t                 seg_line,
    output logic                       seg_full,
    output wr_class_e                  seg_class,
    output wbuf_idx_t                  seg_wbuf_idx,
    output logic                       seg_inactive,
    output burst_t                     seg_burst,
    output axi_id_t                    seg_id
);

  localparam int unsigned AwDepth = 2;
  localparam int unsigned WalkDepth = 4;
  localparam int unsigned SegDepth = 8;
  localparam int unsigned OffsetW = 10;
  localparam int unsigned UpperW = AddrW - OffsetW;
  localparam int unsigned AwCountW = $clog2(AwDepth + 1);
  localparam int unsigned WalkCountW = $clog2(WalkDepth + 1);
  localparam int unsigned SegCountW = $clog2(SegDepth + 1);

  typedef struct packed {
    axi_id_t            id;
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    logic [1:0]         kind;
    wr_class_e          wr_class;
    logic               inactive;
  } aw_entry_t;

  typedef struct packed {
    aw_entry_t aw;
    burst_t    burst;
  } walk_entry_t;

  typedef struct packed {
    line_addr_t line;
    logic       full;
    wr_class_e  wr_class;
    wbuf_idx_t  wbuf_idx;
    burst_t     burst;
    axi_id_t    id;
    logic       inactive;
  } seg_entry_t;

  // AW ACCEPT
  aw_entry_t aw_push_entry;
  aw_entry_t aw_head;
  logic aw_not_empty;
  logic aw_full;
  logic aw_fire;
  logic open_go;
  logic b_fire;
  logic [AwCountW-1:0] aw_count;
  logic aw_head_stale;
  aw_entry_t aw_head_marked;

  assign awready = ports_open && !aw_full;
  assign aw_fire = awvalid && awready;
  assign aw_push_entry = '{
          id: awid,
          addr: awaddr,
          len: awlen,
          size: awsize,
          kind: awburst,
          wr_class: wr_class_e'(awuser),
          inactive: !link_active
      };

  iny_fifo #(
      .Depth(AwDepth),
      .Width($bits(aw_entry_t))
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (aw_fire),
      .push_data(aw_push_entry),
      .pop      (open_go),
      .head     (aw_head),
      .not_empty(aw_not_empty),
      .full     (aw_full),
      .count    (aw_count)
  );

  iny_stale_count #(
      .CountW(AwCountW)
  ) u_aw_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_down (link_down),
      .push      (aw_fire),
      .pop       (open_go),
      .count     (aw_count),
      .head_stale(aw_head_stale)
  );

  always_comb begin
    aw_head_marked = aw_head;
    aw_head_marked.inactive = aw_head.inactive || aw_head_stale;
  end

  // BURST OPEN
  localparam int unsigned NumIds = 1 << AxiIdW;

  burst_lines_t head_lines;
  logic walk_full;
  logic [WrBurstDepth-1:0] burst_free;
  logic [WrBurstDepth-1:0] burst_done;
  logic [WrBurstDepth-1:0] burst_error;
  burst_t burst_alloc;
  logic burst_any;

  iny_axi_burst_lines u_head_lines (
      .addr          (aw_head.addr[15:0]),
      .size          (aw_head.size),
      .len           (aw_head.len),
      .kind          (aw_head.kind),
      .lines         (head_lines),
      /* verilator lint_off PINCONNECTEMPTY */  // the W walker wraps by itself
      .wrap_line_mask()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    burst_alloc = '0;
    for (int i = WrBurstDepth - 1; i >= 0; i--) begin
      if (burst_free[i]) burst_alloc = burst_t'(i);
    end
  end

  assign burst_any = (burst_free != '0);
  assign open_go   = aw_not_empty && !walk_full && burst_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
    end else begin
      open_valid <= open_go;
    end
  end

  always_ff @(posedge clk) begin
    if (open_go) begin
      open_burst <= burst_alloc;
      open_lines <= head_lines;
    end
  end

  // PER-ID BURST LISTS
  // Each ID keeps its open bursts in AW order as a linked list of slots. A burst leaves its list
  // when its B is queued, and its slot is freed when the B is taken.
  typedef struct packed {
    axi_id_t id;
    burst_t  burst;
    logic    error;
  } b_entry_t;

  burst_t list_head[NumIds];
  burst_t list_tail[NumIds];
  logic [NumIds-1:0] list_busy;
  burst_t burst_next[WrBurstDepth];
  logic [NumIds-1:0] id_ready;
  logic [NumIds-1:0] id_grant;
  axi_id_t grant_id;
  burst_t grant_burst;
  logic b_load;
  logic b_full;
  b_entry_t b_push_entry;
  b_entry_t b_head;
  logic grant_last;
  logic append_to_empty;

  // head_done mirrors the done bit of each ID's head burst, so the ID select needs no read of the
  // per-burst vector.
  logic [NumIds-1:0] head_done;
  burst_t grant_next;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      id_ready[id] = list_busy[id] && head_done[id];
    end
  end

  iny_rr_arb #(
      .Width(NumIds)
  ) u_b_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(id_ready),
      .advance(b_load),
      .grant  (id_grant)
  );

  assign grant_id = id_of_grant(id_grant);
  assign grant_burst = list_head[grant_id];
  assign grant_next = burst_next[grant_burst];
  assign b_load = (id_ready != '0) && !b_full;
  assign grant_last = (list_head[grant_id] == list_tail[grant_id]);
  assign append_to_empty = !list_busy[aw_head.id] || (b_load && (grant_id == aw_head.id) && grant_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_busy <= '0;
    end else begin
      if (b_load && grant_last) list_busy[grant_id] <= 1'b0;
      if (open_go) list_busy[aw_head.id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) list_head[grant_id] <= grant_next;
    if (open_go) begin
      list_tail[aw_head.id] <= burst_alloc;
      if (append_to_empty) list_head[aw_head.id] <= burst_alloc;
      else burst_next[list_tail[aw_head.id]] <= burst_alloc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_done <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (open_go && append_to_empty && (aw_head.id == axi_id_t'(id))) begin
          head_done[id] <= 1'b0;
        end else if (b_load && (grant_id == axi_id_t'(id))) begin
          head_done[id] <= burst_done[grant_next] || (done_valid && (done_burst == grant_next));
        end else if (done_valid && (done_burst == list_head[id])) begin
          head_done[id] <= 1'b1;
        end
      end
    end
  end

  // B RESPONSE
  assign b_push_entry = '{id: grant_id, burst: grant_burst, error: burst_error[grant_burst]};

  iny_fifo #(
      .Depth(2),
      .Width($bits(b_entry_t))
  ) u_b_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (b_load),
      .push_data(b_push_entry),
      .pop      (b_fire),
      .head     (b_head),
      .not_empty(bvalid),
      .full     (b_full),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign bid = b_head.id;
  assign bresp = b_head.error ? AXI_SLVERR : AXI_OKAY;
  assign b_fire = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_free  <= '1;
      burst_done  <= '0;
      burst_error <= '0;
    end else begin
      if (open_go) burst_free[burst_alloc] <= 1'b0;
      if (b_fire) burst_free[b_head.burst] <= 1'b1;
      if (done_valid) begin
        burst_done[done_burst]  <= 1'b1;
        burst_error[done_burst] <= done_error;
      end
      if (b_load) burst_done[grant_burst] <= 1'b0;
    end
  end

  // W WALKER QUEUE
  walk_entry_t walk_push_entry;
  walk_entry_t walk_head;
  logic walk_not_empty;
  logic walk_pop;
  logic [WalkCountW-1:0] walk_count;
  logic walk_head_stale;

  assign walk_push_entry = '{aw: aw_head_marked, burst: burst_alloc};

  iny_fifo #(
      .Depth(WalkDepth),
      .Width($bits(walk_entry_t))
  ) u_walk_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (open_go),
      .push_data(walk_push_entry),
      .pop      (walk_pop),
      .head     (walk_head),
      .not_empty(walk_not_empty),
      .full     (walk_full),
      .count    (walk_count)
  );

  iny_stale_count #(
      .CountW(WalkCountW)
  ) u_walk_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_down (link_down),
      .push      (open_go),
      .pop       (walk_pop),
      .count     (walk_count),
      .head_stale(walk_head_stale)
  );

  // BEAT WALKER
  logic beat_active;
  logic [3:0] beat_line_index;
  logic beat_line_last;
  logic beat_burst_last;
  logic beat_carry;
  line_strb_t beat_lanes;
  logic w_fire;
  logic [UpperW-1:0] w_upper;
  logic [UpperW-1:0] w_upper_next;
  wr_class_e w_class;
  burst_t w_burst;
  axi_id_t w_id;
  logic w_inactive;

  assign walk_pop = walk_not_empty && (!beat_active || (w_fire && beat_burst_last));

  iny_axi_burst u_beat (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (walk_pop),
      .load_offset(walk_head.aw.addr[OffsetW-1:0]),
      .load_size  (walk_head.aw.size),
      .load_len   (walk_head.aw.len),
      .load_kind  (walk_head.aw.kind),
      .step       (w_fire),
      .active     (beat_active),
      .line_index (beat_line_index),
      .line_last  (beat_line_last),
      .burst_last (beat_burst_last),
      .carry      (beat_carry),
      .lane_mask  (beat_lanes)
  );

  // The incremented upper address is kept ready in a register because an INCR burst crosses a
  // 1 KiB boundary at most once every 16 beats.
  always_ff @(posedge clk) begin
    if (walk_pop) begin
      w_upper <= walk_head.aw.addr[AddrW-1:OffsetW];
      w_upper_next <= walk_head.aw.addr[AddrW-1:OffsetW] + 1'b1;
      w_class <= walk_head.aw.wr_class;
      w_burst <= walk_head.burst;
      w_id <= walk_head.aw.id;
    end else if (w_fire && beat_carry) begin
      w_upper <= w_upper_next;
      w_upper_next <= w_upper_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_inactive <= 1'b0;
    end else if (link_down) begin
      w_inactive <= 1'b1;
    end else if (walk_pop) begin
      w_inactive <= walk_head.aw.inactive || walk_head_stale;
    end
  end

  // FREE LIST
  logic [WbufDepth-1:0] free_vec;
  logic [WbufDepth-1:0] alloc_onehot;
  logic [WbufDepth-1:0] release_onehot;
  logic free_any;
  wbuf_idx_t free_pick;
  logic alloc;

  always_comb begin
    free_pick = '0;
    for (int i = WbufDepth - 1; i >= 0; i--) begin
      if (free_vec[i]) free_pick = wbuf_idx_t'(i);
    end
  end

  assign free_any = (free_vec != '0);

  always_comb begin
    release_onehot = '0;
    if (wbuf_rd_valid && wbuf_rd_release) release_onehot[wbuf_rd_idx] = 1'b1;
    if (wbuf_free_valid) release_onehot[wbuf_free_idx] = 1'b1;
    if (drop_valid) release_onehot[drop_idx] = 1'b1;
    alloc_onehot = '0;
    if (alloc) alloc_onehot[free_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_vec <= '1;
    end else begin
      free_vec <= (free_vec & ~alloc_onehot) | release_onehot;
    end
  end

  // STROBE MERGE
  // Flush-class bursts take no buffer line and their W data is dropped.
  logic seg_open;
  wbuf_idx_t seg_idx;
  line_strb_t seg_strb;
  wbuf_idx_t beat_idx;
  line_strb_t beat_strb;  // strobes inside the byte range of the beat
  line_strb_t strb_next;
  logic flush_class;
  logic [LineBits-1:0] wdata_mask;
  seg_entry_t seg_push_entry;
  seg_entry_t seg_head;
  logic seg_queue_full;
  logic seg_not_empty;

  assign flush_class = (w_class == WR_CLASS_FLUSH);
  assign wready = ports_open && beat_active && !seg_queue_full && (flush_class || seg_open || free_any);
  assign w_fire = wvalid && wready;
  assign alloc = w_fire && !seg_open && !flush_class;
  assign beat_idx = seg_open ? seg_idx : free_pick;
  assign beat_strb = wstrb & beat_lanes;
  assign strb_next = (seg_open ? seg_strb : '0) | beat_strb;

  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      wdata_mask[b*8+:8] = {8{beat_strb[b]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_open <= 1'b0;
    end else if (w_fire) begin
      seg_open <= !beat_line_last && !flush_class;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      seg_idx  <= beat_idx;
      seg_strb <= strb_next;
    end
  end

  // WRITE BUFFER
  logic rd_valid_q;
  line_data_t buf_rdata;
  line_strb_t buf_rstrb;

  iny_rf_1r1w #(
      .Depth(WbufDepth),
      .Width(LineBits)
  ) u_wbuf_data (
      .clk    (clk),
      .rd_en  (wbuf_rd_valid),
      .rd_addr(wbuf_rd_idx),
      .rd_data(buf_rdata),
      .wr_en  (w_fire && !flush_class),
      .wr_addr(beat_idx),
      .wr_data(wdata),
      .wr_mask(wdata_mask)
  );

  iny_rf_1r1w #(
      .Depth(WbufDepth),
      .Width(LineBytes)
  ) u_wbuf_strb (
      .clk    (clk),
      .rd_en  (wbuf_rd_valid),
      .rd_addr(wbuf_rd_idx),
      .rd_data(buf_rstrb),
      .wr_en  (w_fire && beat_line_last && !flush_class),
      .wr_addr(beat_idx),
      .wr_data(strb_next),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= wbuf_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      wbuf_rd_data <= buf_rdata;
      wbuf_rd_strb <= buf_rstrb;
    end
  end

  // LINE QUEUE
  logic seg_push;
  logic seg_pop;
  logic [SegCountW-1:0] seg_count;
  logic seg_head_stale;

  assign seg_push = w_fire && beat_line_last;
  assign seg_pop = seg_valid && seg_ready;
  assign seg_push_entry = '{
          line: {w_upper, beat_line_index},
          full: &strb_next,
          wr_class: w_class,
          wbuf_idx: beat_idx,
          burst: w_burst,
          id: w_id,
          inactive: w_inactive
      };

  iny_fifo #(
      .Depth(SegDepth),
      .Width($bits(seg_entry_t))
  ) u_seg_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (seg_push),
      .push_data(seg_push_entry),
      .pop      (seg_pop),
      .head     (seg_head),
      .not_empty(seg_not_empty),
      .full     (seg_queue_full),
      .count    (seg_count)
  );

  iny_stale_count #(
      .CountW(SegCountW)
  ) u_seg_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_down (link_down),
      .push      (seg_push),
      .pop       (seg_pop),
      .count     (seg_count),
      .head_stale(seg_head_stale)
  );

  assign seg_valid = seg_not_empty;
  assign seg_line = seg_head.line;
  assign seg_full = seg_head.full;
  assign seg_class = seg_head.wr_class;
  assign seg_wbuf_idx = seg_head.wbuf_idx;
  assign seg_burst = seg_head.burst;
  assign seg_id = seg_head.id;
  assign seg_inactive = seg_head.inactive || seg_head_stale;

endmodule
