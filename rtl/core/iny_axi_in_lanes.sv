// Write fence, read steering and the per-bank lane queues of one AXI port.
module iny_axi_in_lanes
  import iny_pkg::*;
#(
    parameter int unsigned Port = 0,
    parameter int unsigned LaneDepth = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           link_down,
    input  logic       [(1 << AxiIdW)-1:0] ordered_mask,
    input  logic                           read_valid,
    output logic                           read_ready,
    input  line_addr_t                     read_line,
    input  rob_slot_t                      read_slot,
    input  logic                           read_inactive,
    input  logic                           write_valid,
    output logic                           write_ready,
    input  line_addr_t                     write_line,
    input  logic                           write_full,
    input  wr_class_e                      write_class,
    input  wbuf_idx_t                      write_wbuf_idx,
    input  burst_t                         write_burst,
    input  axi_id_t                        write_id,
    input  logic                           write_inactive,
    output logic                           drop_valid,
    output wbuf_idx_t                      drop_idx,
    output logic                           fail_valid,
    output burst_t                         fail_burst,
    output logic                           weak_issue,
    input  logic                           weak_pending,
    input  logic                           weak_orphaned,
    output logic       [     NumBanks-1:0] read_lane_valid,
    output line_op_t   [     NumBanks-1:0] read_lane_op,
    input  logic       [     NumBanks-1:0] read_lane_ready,
    output logic       [     NumBanks-1:0] write_lane_valid,
    output line_op_t   [     NumBanks-1:0] write_lane_op,
    input  logic       [     NumBanks-1:0] write_lane_ready
);

  // WRITE FENCE
  // Every weak op ahead of the head in AW order is either in a write lane queue, taken last cycle
  // or counted in weak_pending, so an ordered write at the head waits for all three to clear.
  localparam int unsigned WeakQueuedW = $clog2(NumBanks * LaneDepth + 1);

  bank_t write_bank;
  lop_kind_e write_kind;
  line_op_t write_op;
  logic [NumBanks-1:0] write_queue_full;
  logic [WeakQueuedW-1:0] weak_queued;
  logic weak_issue_q;
  logic weak_ahead;
  logic write_ordered;
  logic write_held;
  logic write_fail;
  logic write_push;

  always_comb begin
    unique case (write_class)
      WR_CLASS_OWN: write_kind = LOP_WR_OWN;
      WR_CLASS_WEAK: write_kind = LOP_WR_WEAK;
      WR_CLASS_STRONG: write_kind = LOP_WR_STRONG;
      default: write_kind = LOP_FLUSH;
    endcase
  end

  assign write_op = '{
          kind: write_kind,
          line: write_line,
          full: write_full,
          port: port_t'(Port),
          rob_slot: '0,
          wbuf_idx: (write_class == WR_CLASS_FLUSH) ? '0 : write_wbuf_idx,
          burst: write_burst,
          inactive: write_inactive
      };

  assign write_bank = bank_of(write_line);
  assign write_ordered = ordered_mask[write_id];
  assign weak_ahead = weak_pending || weak_issue_q || (weak_queued != '0);
  assign write_held = write_ordered && weak_ahead;
  assign write_fail = write_valid && write_held && weak_orphaned;
  assign write_push = write_valid && !write_held && !write_queue_full[write_bank];
  assign write_ready = write_push || write_fail;

  // An ordered write held behind an orphaned weak write fails without entering a bank.
  assign fail_valid = write_fail;
  assign fail_burst = write_burst;
  assign drop_valid = write_fail && (write_class != WR_CLASS_FLUSH);
  assign drop_idx = write_wbuf_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_issue_q <= 1'b0;
      weak_queued  <= '0;
    end else begin
      weak_issue_q <= weak_issue;
      weak_queued <= weak_queued + WeakQueuedW'(write_push && (write_kind == LOP_WR_WEAK)) -
          WeakQueuedW'(weak_issue);
    end
  end

  // READ STEERING
  bank_t read_bank;
  line_op_t read_op;
  logic [NumBanks-1:0] read_queue_full;

  assign read_bank = bank_of(read_line);
  assign read_ready = !read_queue_full[read_bank];

  assign read_op = '{
          kind: LOP_READ,
          line: read_line,
          full: 1'b0,
          port: port_t'(Port),
          rob_slot: read_slot,
          wbuf_idx: '0,
          burst: '0,
          inactive: read_inactive
      };

  // LANE QUEUES
  // Each bank has a read and a write queue, so an op that its bank holds back stops only the ops
  // behind it in the same queue. Ops of one line share a bank, which keeps writes of one line in
  // AW order.
  localparam int unsigned LaneCountW = $clog2(LaneDepth + 1);

  logic [NumBanks-1:0] read_queue_valid;
  logic [NumBanks-1:0] read_take;
  logic [NumBanks-1:0] write_queue_valid;
  logic [NumBanks-1:0] write_take;
  logic [NumBanks-1:0] weak_head;
  line_op_t [NumBanks-1:0] read_head;
  line_op_t [NumBanks-1:0] write_head;
  logic [NumBanks-1:0][LaneCountW-1:0] read_count;
  logic [NumBanks-1:0][LaneCountW-1:0] write_count;
  logic weak_token_valid;
  bank_t weak_token_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic read_push;
    logic write_lane_push;
    logic [LaneCountW-1:0] read_stale;
    logic [LaneCountW-1:0] write_stale;
    line_op_t read_marked;
    line_op_t write_marked;

    assign read_push = read_valid && read_ready && (read_bank == bank_t'(b));
    assign write_lane_push = write_push && (write_bank == bank_t'(b));

    iny_fifo #(
        .Depth(LaneDepth),
        .Width($bits(line_op_t))
    ) u_read_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (read_push),
        .push_data(read_op),
        .pop      (read_take[b]),
        .head     (read_head[b]),
        .not_empty(read_queue_valid[b]),
        .full     (read_queue_full[b]),
        .count    (read_count[b])
    );

    iny_fifo #(
        .Depth(LaneDepth),
        .Width($bits(line_op_t))
    ) u_write_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (write_lane_push),
        .push_data(write_op),
        .pop      (write_take[b]),
        .head     (write_head[b]),
        .not_empty(write_queue_valid[b]),
        .full     (write_queue_full[b]),
        .count    (write_count[b])
    );

    // Every op held at a link-down fails, however many link-downs pass before it leaves. The ops
    // present are the oldest of the queue, so a stale count at the head replaces a flag per entry.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_stale  <= '0;
        write_stale <= '0;
      end else if (link_down) begin
        read_stale  <= read_count[b] + LaneCountW'(read_push) - LaneCountW'(read_take[b]);
        write_stale <= write_count[b] + LaneCountW'(write_lane_push) - LaneCountW'(write_take[b]);
      end else begin
        if (read_take[b] && (read_stale != '0)) read_stale <= read_stale - 1'b1;
        if (write_take[b] && (write_stale != '0)) write_stale <= write_stale - 1'b1;
      end
    end

    always_comb begin
      read_marked = read_head[b];
      read_marked.inactive = read_head[b].inactive || (read_stale != '0);
      write_marked = write_head[b];
      write_marked.inactive = write_head[b].inactive || (write_stale != '0);
    end

    assign read_lane_op[b] = read_marked;
    assign write_lane_op[b] = write_marked;

    assign weak_head[b] = write_queue_valid[b] && (write_head[b].kind == LOP_WR_WEAK);
    assign write_lane_valid[b] = write_queue_valid[b] &&
        (!weak_head[b] || (weak_token_valid && (weak_token_bank == bank_t'(b))));

    assign read_lane_valid[b] = read_queue_valid[b];
    assign read_take[b] = read_queue_valid[b] && read_lane_ready[b];
    assign write_take[b] = write_lane_valid[b] && write_lane_ready[b];
  end

  // WEAK TOKEN
  // The ordering unit counts one weak issue per cycle, so only the bank queue holding the token
  // offers a weak op. The token stays until that op is taken, which keeps the lane valid stable.
  logic [NumBanks-1:0] weak_request;
  logic [NumBanks-1:0] weak_grant;
  logic weak_token_take;
  logic weak_token_load;
  bank_t weak_grant_bank;

  assign weak_token_take = weak_token_valid && write_take[weak_token_bank];
  assign weak_token_load = !weak_token_valid || weak_token_take;
  assign weak_request = weak_head & ~(weak_token_valid ? (NumBanks'(1) << weak_token_bank) : '0);

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_weak_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(weak_request),
      .advance(weak_token_load),
      .grant  (weak_grant)
  );

  always_comb begin
    weak_grant_bank = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (weak_grant[b]) weak_grant_bank = bank_t'(b);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_token_valid <= 1'b0;
      weak_token_bank  <= '0;
    end else if (weak_token_load) begin
      weak_token_valid <= (weak_request != '0);
      weak_token_bank  <= weak_grant_bank;
    end
  end

  assign weak_issue = weak_token_take;

endmodule
