// H2D error lane: one queue for the dropped messages in arrival order and the busy read-tracker line lookup.
module iny_h2d_err
  import iny_pkg::*;
  import iny_h2d_pkg::*;
(
    input logic clk,
    input logic rst_n,

    iny_h2d_rt_if.h2d    h2d_rt,
    iny_h2d_maint_if.h2d h2d_maint,
    iny_h2d_drop_if.err  drop,
    iny_event_if.source  events
);

  localparam int unsigned NumInputs = 3;  // Rsp lane 0, Rsp lane 1, Data
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef struct packed {
    err_class_e err_class;
    cqid_t      cqid;
    line_addr_t line;
    logic       rd_named;  // line still to be read from the read-tracker copy
    rd_gen_t    gen;
  } dropped_t;

  // ALLOCATION GENERATIONS
  // Advanced at every allocation of a read tracker. A check captures the count, and a lookup whose
  // count no longer matches knows that its tracker was allocated again and its line overwritten.
  logic [NumRdTrk-1:0][RdGenW-1:0] rd_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_gen <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (h2d_rt.alloc_valid[b]) begin
          rd_gen[b*RdTrkPerBank+int'(h2d_rt.alloc_idx[b])] <= rd_gen[b*RdTrkPerBank+int'(h2d_rt.alloc_idx[b])] + 1'b1;
        end
      end
    end
  end

  assign drop.rd_gen = rd_gen;

  // QUEUE
  // Drops of one cycle enter in lane order, so the log sees them in the order they were accepted.
  // Drops beyond the free entries are not logged.
  logic       [  NumInputs-1:0] in_valid;
  dropped_t                     in_entry    [NumInputs];
  logic       [  NumInputs-1:0] in_push;
  logic       [QueuePtrW-1:0]   in_slot     [NumInputs];
  dropped_t                     slots       [QueueDepth];
  logic       [QueuePtrW-1:0]   write_ptr;
  logic       [QueuePtrW-1:0]   read_ptr;
  logic       [QueueCountW-1:0] count;
  logic       [QueueCountW-1:0] room;
  logic       [QueueCountW-1:0] pushes;
  logic                         pop;

  for (genvar lane = 0; lane < 2; lane++) begin : g_rsp_in
    assign in_valid[lane] = drop.rsp_valid[lane];
    assign in_entry[lane] = '{
            err_class: drop.rsp_class[lane],
            cqid: drop.rsp_cqid[lane],
            line: drop.rsp_line[lane],
            rd_named: drop.rsp_rd_named[lane],
            gen: drop.rsp_gen[lane]
        };
  end

  assign in_valid[2] = drop.data_valid;
  assign in_entry[2] = '{
          err_class: ERR_PROTOCOL,
          cqid: drop.data_cqid,
          line: drop.data_line,
          rd_named: drop.data_rd_named,
          gen: drop.data_gen
      };

  assign pop  = (count != '0);
  assign room = QueueCountW'(QueueDepth) - count + QueueCountW'(pop);

  always_comb begin
    pushes = '0;
    for (int src = 0; src < NumInputs; src++) begin
      in_slot[src] = write_ptr + QueuePtrW'(pushes);
      in_push[src] = in_valid[src] && (pushes < room);
      pushes += QueueCountW'(in_push[src]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + QueuePtrW'(pushes);
      read_ptr  <= read_ptr + QueuePtrW'(pop);
      count     <= count + pushes - QueueCountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int src = 0; src < NumInputs; src++) begin
      if (in_push[src]) slots[in_slot[src]] <= in_entry[src];
    end
  end

  // PICK
  logic     pick_valid;
  dropped_t pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) pick <= slots[read_ptr];
  end

  // READ-TRACKER LINES
  // One copy per bank, written at allocation and read for the picked drop. An allocation of the
  // tracker in the read cycle makes the read undefined, and it changes the generation, so it counts
  // as a mismatch as well.
  rd_flat_t   pick_flat;
  bank_t      pick_bank;
  rd_trk_t    pick_idx;
  logic       pick_read;
  logic       pick_realloc;
  line_addr_t rf_line[NumBanks];

  assign pick_bank = pick.cqid[6+:BankW];
  assign pick_idx = pick.cqid[RdTrkW-1:0];
  assign pick_flat = rd_flat_of(pick_bank, pick_idx);
  assign pick_read = pick_valid && pick.rd_named;
  assign pick_realloc = (rd_gen[pick_flat] != pick.gen) ||
      (h2d_rt.alloc_valid[pick_bank] && (h2d_rt.alloc_idx[pick_bank] == pick_idx));

  for (genvar b = 0; b < NumBanks; b++) begin : g_rd_line
    iny_rf_1r1w #(
        .Depth(RdTrkPerBank),
        .Width(LineAddrW)
    ) u_rd_line (
        .clk    (clk),
        .rd_en  (pick_read && (pick_bank == bank_t'(b))),
        .rd_addr(pick_idx),
        .rd_data(rf_line[b]),
        .wr_en  (h2d_rt.alloc_valid[b]),
        .wr_addr(h2d_rt.alloc_idx[b]),
        .wr_data(h2d_rt.alloc_line[b]),
        .wr_mask({LineAddrW{1'b1}})
    );
  end

  // LOOKUP
  logic       lookup_valid;
  err_class_e lookup_class;
  cqid_t      lookup_cqid;
  line_addr_t lookup_carried;  // line taken at the check
  logic       lookup_named;
  logic       lookup_unknown;
  line_addr_t lookup_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      lookup_class   <= pick.err_class;
      lookup_cqid    <= pick.cqid;
      lookup_carried <= pick.line;
      lookup_named   <= pick.rd_named;
      lookup_unknown <= pick.rd_named && pick_realloc;
    end
  end

  always_comb begin
    lookup_line = lookup_carried;
    if (lookup_named) lookup_line = lookup_unknown ? '0 : rf_line[lookup_cqid[6+:BankW]];
  end

  // LOG OUTPUT
  logic       out_valid;
  err_event_t out_err;
  logic       out_unknown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      out_err     <= '{err_class: lookup_class, tag: lookup_cqid, line: lookup_line};
      out_unknown <= lookup_unknown;
    end
  end

  assign events.err_valid[ErrSrcH2d] = out_valid;
  assign events.err[ErrSrcH2d]       = out_err;
  assign h2d_maint.err_line_unknown  = out_valid && out_unknown;

endmodule
