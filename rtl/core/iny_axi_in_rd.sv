// Read side of one AXI port: AR queue, line walker, reorder buffer and R in order per ID.
module iny_axi_in_rd
  import iny_pkg::*;
#(
    parameter int unsigned CompleteBurstMax = 16  // longest burst that waits for all its lines
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ports_open,
    input  logic                     link_active,
    input  logic                     link_down,
    input  logic                     arvalid,
    output logic                     arready,
    input  axi_id_t                  arid,
    input  logic       [  AddrW-1:0] araddr,
    input  logic       [AxiLenW-1:0] arlen,
    input  logic       [        2:0] arsize,
    input  logic       [        1:0] arburst,
    output logic                     rvalid,
    input  logic                     rready,
    output axi_id_t                  rid,
    output line_data_t               rdata,
    output logic       [        1:0] rresp,
    output logic                     rlast,
    input  logic                     rdret_valid,
    input  rob_slot_t                rdret_slot,
    input  line_data_t               rdret_data,
    input  logic                     rdret_error,
    output logic                     issue_valid,
    output line_addr_t               issue_line,
    output rob_slot_t                issue_slot,
    output logic                     issue_inactive,
    input  logic                     issue_ready
);

  localparam int unsigned IssueDepth = 4;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OffsetW = 10;
  localparam int unsigned NumIds = 1 << AxiIdW;
  localparam int unsigned IssueCountW = $clog2(IssueDepth + 1);
  localparam int unsigned ArrivedW = $clog2(CompleteBurstMax + 1);

  if (CompleteBurstMax > RobDepth) begin : g_bad_complete_max
    $error("iny_axi_in_rd cannot hold a complete burst of CompleteBurstMax lines");
  end

  typedef logic [ArrivedW-1:0] arrived_t;

  typedef struct packed {
    axi_id_t            id;
    logic [AddrW-1:0]   addr;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    logic [1:0]         kind;
    logic               inactive;
  } issue_entry_t;

  // beat walk of a burst, kept in the slot of its first line
  typedef struct packed {
    logic [OffsetW-1:0] offset;
    logic [AxiLenW-1:0] len;
    logic [2:0]         size;
    logic [1:0]         kind;
  } walk_param_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
    logic       last;
    line_data_t data;
  } beat_t;

  // AR ACCEPT
  issue_entry_t issue_push_entry;
  issue_entry_t issue_head;
  logic issue_not_empty;
  logic issue_full;
  logic issue_pop;
  logic ar_fire;
  logic [IssueCountW-1:0] issue_count;
  logic issue_head_stale;
  logic issue_head_inactive;

  assign arready = ports_open && !issue_full;
  assign ar_fire = arvalid && arready;
  assign issue_push_entry = '{
          id: arid,
          addr: araddr,
          len: arlen,
          size: arsize,
          kind: arburst,
          inactive: !link_active
      };

  iny_fifo #(
      .Depth(IssueDepth),
      .Width($bits(issue_entry_t))
  ) u_issue_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ar_fire),
      .push_data(issue_push_entry),
      .pop      (issue_pop),
      .head     (issue_head),
      .not_empty(issue_not_empty),
      .full     (issue_full),
      .count    (issue_count)
  );

  // STALE MARKING
  iny_stale_count #(
      .CountW(IssueCountW)
  ) u_issue_stale (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_down (link_down),
      .push      (ar_fire),
      .pop       (issue_pop),
      .count     (issue_count),
      .head_stale(issue_head_stale)
  );

  assign issue_head_inactive = issue_head.inactive || issue_head_stale;

  // LINE WALKER
  burst_lines_t head_lines;
  logic [3:0] head_wrap_mask;
  logic walk_active;
  logic walk_first;
  axi_id_t walk_id;
  walk_param_t walk_param;
  line_addr_t walk_line;
  line_addr_t walk_next_line;
  burst_lines_t walk_left;
  logic [3:0] walk_wrap_mask;
  logic walk_done;
  logic issue_take;
  logic slot_any;
  rob_slot_t slot_pick;
  logic walk_counted;  // returned only once every line has arrived
  rob_slot_t walk_first_slot;

  iny_axi_burst_lines u_head_lines (
      .addr          (issue_head.addr[15:0]),
      .size          (issue_head.size),
      .len           (issue_head.len),
      .kind          (issue_head.kind),
      .lines         (head_lines),
      .wrap_line_mask(head_wrap_mask)
  );

  assign issue_valid = walk_active && slot_any;
  assign issue_line  = walk_line;
  assign issue_slot  = slot_pick;
  assign issue_take  = issue_valid && issue_ready;
  assign walk_done   = !walk_active || (issue_take && (walk_left == burst_lines_t'(1)));
  assign issue_pop   = walk_done && issue_not_empty;

  always_comb begin
    if (walk_wrap_mask != '0) begin
      walk_next_line = walk_line;
      walk_next_line[3:0] = (walk_line[3:0] & ~walk_wrap_mask) | ((walk_line[3:0] + 4'd1) & walk_wrap_mask);
    end else begin
      walk_next_line = walk_line + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_first  <= 1'b0;
    end else begin
      if (walk_done) walk_active <= issue_not_empty;
      if (issue_pop) walk_first <= 1'b1;
      else if (issue_take) walk_first <= 1'b0;
    end
  end

  logic walk_inactive;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_inactive <= 1'b0;
    end else if (link_down) begin
      walk_inactive <= 1'b1;
    end else if (issue_pop) begin
      walk_inactive <= issue_head_inactive;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_pop) begin
      walk_line <= issue_head.addr[AddrW-1:LineOffsetW];
      walk_left <= head_lines;
      walk_wrap_mask <= head_wrap_mask;
      walk_id <= issue_head.id;
      walk_counted <= (head_lines > burst_lines_t'(1)) && (head_lines <= burst_lines_t'(CompleteBurstMax));
      walk_param <= '{
          offset: issue_head.addr[OffsetW-1:0],
          len: issue_head.len,
          size: issue_head.size,
          kind: issue_head.kind
      };
    end else if (issue_take) begin
      walk_line <= walk_next_line;
      walk_left <= walk_left - 1'b1;
    end
    if (issue_take && walk_first) walk_first_slot <= slot_pick;
  end

  assign issue_inactive = walk_inactive;

  // SLOT FREE LIST
  // Slots leave in R order per ID, which is not allocation order, so a free vector replaces the
  // ring. A burst longer than the buffer still drains because its own slots come back as R leaves.
  logic [RobDepth-1:0] slot_free;
  logic [RobW:0] rob_used;
  logic line_free;
  rob_slot_t cur_slot;

  always_comb begin
    slot_pick = '0;
    for (int i = RobDepth - 1; i >= 0; i--) begin
      if (slot_free[i]) slot_pick = rob_slot_t'(i);
    end
  end

  assign slot_any = (slot_free != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_free <= '1;
      rob_used  <= '0;
    end else begin
      if (issue_take) slot_free[slot_pick] <= 1'b0;
      if (line_free) slot_free[cur_slot] <= 1'b1;
      rob_used <= rob_used + (RobW + 1)'(issue_take) - (RobW + 1)'(line_free);
    end
  end

  // PER-ID SLOT LISTS
  // Each ID links its slots in AR order. The head of an ID that is not being returned is always
  // the first line of a burst.
  logic [NumIds-1:0] id_busy;
  rob_slot_t id_head[NumIds];
  rob_slot_t id_tail[NumIds];
  rob_slot_t slot_next[RobDepth];
  rob_slot_t head_next;
  rob_slot_t cur_tail;
  axi_id_t cur_id;
  logic [NumIds-1:0] cur_select;  // one-hot copy of cur_id
  logic pop_last;
  logic push_link;
  logic head_advance;

  always_comb begin
    cur_tail = '0;
    for (int id = 0; id < NumIds; id++) begin
      if (cur_select[id]) cur_tail |= id_tail[id];
    end
  end

  assign pop_last = line_free && (cur_slot == cur_tail);
  assign push_link = issue_take && id_busy[walk_id] && !(pop_last && (cur_id == walk_id));
  assign head_next = slot_next[cur_slot];
  assign head_advance = line_free && !pop_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (pop_last && cur_select[id]) id_busy[id] <= 1'b0;
      end
      if (issue_take) id_busy[walk_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < NumIds; id++) begin
      if (head_advance && cur_select[id]) id_head[id] <= head_next;
    end
    if (issue_take) begin
      id_tail[walk_id] <= slot_pick;
      if (!push_link) id_head[walk_id] <= slot_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (push_link) slot_next[id_tail[walk_id]] <= slot_pick;
  end

  // REORDER BUFFER
  // head_filled mirrors the filled bit of each ID's head slot, so the ID select needs no read of
  // the per-slot vector.
  logic [RobDepth-1:0] rob_filled;
  logic [RobDepth-1:0] rob_error;
  logic [NumIds-1:0] head_filled;
  line_data_t rob_rdata;
  logic beat_step;

  iny_rf_1r1w #(
      .Depth(RobDepth),
      .Width(LineBits)
  ) u_rob_data (
      .clk    (clk),
      .rd_en  (beat_step),
      .rd_addr(cur_slot),
      .rd_data(rob_rdata),
      .wr_en  (rdret_valid),
      .wr_addr(rdret_slot),
      .wr_data(rdret_data),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rob_filled <= '0;
      rob_error  <= '0;
    end else begin
      if (rdret_valid) begin
        rob_filled[rdret_slot] <= 1'b1;
        rob_error[rdret_slot]  <= rdret_error;
      end
      if (line_free) rob_filled[cur_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_filled <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (head_advance && cur_select[id]) begin
          head_filled[id] <= rob_filled[head_next] || (rdret_valid && (rdret_slot == head_next));
        end else if (issue_take && !push_link && (walk_id == axi_id_t'(id))) begin
          head_filled[id] <= 1'b0;
        end else if (rdret_valid && (rdret_slot == id_head[id])) begin
          head_filled[id] <= 1'b1;
        end
      end
    end
  end

  // BURST PARAMETERS
  // The beat walk of a burst is kept in a register file at the slot of its first line and copied
  // to a per-ID register when that line becomes the head. The copy lands one cycle after the head
  // moves, so a pick of that ID in that cycle takes it straight from the read port.
  walk_param_t head_param[NumIds];
  walk_param_t param_rdata;
  logic param_read;
  logic param_fill;
  axi_id_t param_fill_id;
  logic beat_burst_last;

  assign param_read = head_advance && beat_burst_last;

  iny_rf_1r1w #(
      .Depth(RobDepth),
      .Width($bits(walk_param_t))
  ) u_slot_param (
      .clk    (clk),
      .rd_en  (param_read),
      .rd_addr(head_next),
      .rd_data(param_rdata),
      .wr_en  (issue_take && walk_first),
      .wr_addr(slot_pick),
      .wr_data(walk_param),
      .wr_mask('1)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_fill <= 1'b0;
    end else begin
      param_fill <= param_read;
    end
  end

  always_ff @(posedge clk) begin
    if (param_read) param_fill_id <= cur_id;
    if (param_fill) head_param[param_fill_id] <= param_rdata;
    if (issue_take && walk_first && !push_link) head_param[walk_id] <= walk_param;
  end

  // ARRIVAL COUNT
  // Lines of a counted burst are counted at its first slot, one stage after the return write.
  // Only counted bursts may count, because the first slot of a longer burst is freed by R while
  // its later lines are still arriving and can be reused by a younger burst.
  rob_slot_t slot_first[RobDepth];
  logic [RobDepth-1:0] slot_counted;
  arrived_t burst_lines[RobDepth];
  arrived_t burst_arrived[RobDepth];
  logic count_valid;
  rob_slot_t count_first;
  arrived_t count_next;
  logic count_done;
  logic next_complete;
  logic [NumIds-1:0] head_counted;
  logic [NumIds-1:0] head_complete;

  always_ff @(posedge clk) begin
    if (issue_take) begin
      slot_first[slot_pick]   <= walk_first ? slot_pick : walk_first_slot;
      slot_counted[slot_pick] <= walk_counted;
    end
    if (issue_take && walk_first) burst_lines[slot_pick] <= arrived_t'(walk_left);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_valid <= 1'b0;
    end else begin
      count_valid <= rdret_valid && slot_counted[rdret_slot];
    end
  end

  always_ff @(posedge clk) begin
    if (rdret_valid) count_first <= slot_first[rdret_slot];
  end

  assign count_next = burst_arrived[count_first] + 1'b1;
  assign count_done = count_valid && (count_next == burst_lines[count_first]);

  always_ff @(posedge clk) begin
    if (count_valid) burst_arrived[count_first] <= count_next;
    if (issue_take && walk_first) burst_arrived[slot_pick] <= '0;
  end

  // HEAD COMPLETE
  // The bit of a new head is loaded with the count it will hold after this edge, so a line
  // counted in the cycle the head moves is not missed.
  assign next_complete = slot_counted[head_next] && ((burst_arrived[head_next] == burst_lines[head_next]) ||
      (count_done && (count_first == head_next)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_counted  <= '0;
      head_complete <= '0;
    end else begin
      for (int id = 0; id < NumIds; id++) begin
        if (param_read && cur_select[id]) begin
          head_counted[id]  <= slot_counted[head_next];
          head_complete[id] <= next_complete;
        end else if (issue_take && !push_link && (walk_id == axi_id_t'(id))) begin
          head_counted[id]  <= walk_counted;
          head_complete[id] <= 1'b0;
        end else if (count_done && (count_first == id_head[id])) begin
          head_complete[id] <= 1'b1;
        end
      end
    end
  end

  // BURST SELECT
  // R moves from ID to ID at burst boundaries. A counted burst is ready once all its lines have
  // arrived, any other once its first line has. Ready IDs are picked round robin, and the ID
  // being returned waits for the next pick because its head moves.
  logic beat_active;
  logic beat_line_last;
  logic beat_load;
  logic [NumIds-1:0] id_ready;
  logic [NumIds-1:0] id_grant;
  axi_id_t grant_id;
  rob_slot_t grant_head;
  walk_param_t grant_param;
  logic [1:0] out_count;
  logic read_valid;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      id_ready[id] = id_busy[id] && (head_counted[id] ? head_complete[id] : head_filled[id]) &&
          !(beat_active && cur_select[id]);
    end
  end

  iny_rr_arb #(
      .Width(NumIds)
  ) u_id_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(id_ready),
      .advance(beat_load),
      .grant  (id_grant)
  );

  assign grant_id = id_of_grant(id_grant);

  always_comb begin
    grant_head = '0;
    for (int id = 0; id < NumIds; id++) begin
      if (id_grant[id]) grant_head |= id_head[id];
    end
  end

  assign grant_param = (param_fill && (param_fill_id == grant_id)) ? param_rdata : head_param[grant_id];
  assign beat_step = beat_active && ((id_busy & head_filled & cur_select) != '0) &&
      ((out_count + 2'(read_valid)) < 2'(OutDepth));
  assign beat_load = (id_ready != '0) && (!beat_active || (beat_step && beat_burst_last));
  assign line_free = beat_step && beat_line_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_id     <= '0;
      cur_select <= NumIds'(1);
    end else if (beat_load) begin
      cur_id     <= grant_id;
      cur_select <= id_grant;
    end
  end

  // CURRENT HEAD
  // cur_slot mirrors id_head[cur_id] in a register, so that the slot reads behind head_filled start
  // at a flop. A pick loads the granted head as it stands, because that ID is busy and is not the
  // one being returned, and no write of the cycle can reach it.
  always_ff @(posedge clk) begin
    if (beat_load) begin
      cur_slot <= grant_head;
    end else if (issue_take && !push_link && (walk_id == cur_id)) begin
      cur_slot <= slot_pick;
    end else if (head_advance) begin
      cur_slot <= head_next;
    end
  end

  iny_axi_burst u_beat (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (beat_load),
      .load_offset(grant_param.offset),
      .load_size  (grant_param.size),
      .load_len   (grant_param.len),
      .load_kind  (grant_param.kind),
      .step       (beat_step),
      .active     (beat_active),
      /* verilator lint_off PINCONNECTEMPTY */  // R lanes follow the address, no line bits needed
      .line_index (),
      /* verilator lint_on PINCONNECTEMPTY */
      .line_last  (beat_line_last),
      .burst_last (beat_burst_last),
      /* verilator lint_off PINCONNECTEMPTY */  // R needs no upper address and returns the whole line
      .carry      (),
      .lane_mask  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // R OUTPUT
  // The reorder data arrives one cycle after the read, so a beat is started only while the output
  // queue has room for it and the beat already in flight.
  logic read_last;
  axi_id_t read_id;
  logic [1:0] read_resp;
  beat_t out_push;
  beat_t out_head;
  logic out_not_empty;
  logic out_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= beat_step;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_step) begin
      read_id   <= cur_id;
      read_last <= beat_burst_last;
      read_resp <= rob_error[cur_slot] ? AXI_SLVERR : AXI_OKAY;
    end
  end

  assign out_push = '{id: read_id, resp: read_resp, last: read_last, data: rob_rdata};
  assign out_pop  = rvalid && rready;

  iny_fifo #(
      .Depth(OutDepth),
      .Width($bits(beat_t))
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (read_valid),
      .push_data(out_push),
      .pop      (out_pop),
      .head     (out_head),
      .not_empty(out_not_empty),
      /* verilator lint_off PINCONNECTEMPTY */  // room is tracked with count
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count    (out_count)
  );

  assign rvalid = out_not_empty;
  assign rid = out_head.id;
  assign rresp = out_head.resp;
  assign rlast = out_head.last;
  assign rdata = out_head.data;

endmodule
