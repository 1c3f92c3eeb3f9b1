// Assertions for the H2D error queue order and the read-tracker line lookup.
module iny_h2d_err_chk
  import iny_pkg::*;
#(
    parameter int unsigned QueueCountW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic       [NumBanks-1:0] alloc_valid,
    input rd_trk_t                   alloc_idx  [NumBanks],
    input line_addr_t                alloc_line [NumBanks],

    input logic       [         2:0] in_valid,
    input logic       [         2:0] in_push,
    input cqid_t                     in_cqid    [3],
    input err_class_e                in_class   [3],
    input logic       [         2:0] in_rd_named,
    input logic       [QueueCountW-1:0] room,
    input logic                      pop,
    input logic                      pick_valid,

    input logic       out_valid,
    input err_event_t out_err,
    input logic       out_unknown
);

  localparam int unsigned PickToLog = 2;

  typedef struct packed {
    logic       named;
    err_class_e err_class;
    cqid_t      cqid;
    line_addr_t line;
    int         allocs;
  } expected_t;

  // TRACKER MODEL
  line_addr_t trk_line  [NumRdTrk];
  int         trk_allocs[NumRdTrk];
  logic [NumRdTrk-1:0] alloc_now;

  always_comb begin
    alloc_now = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (alloc_valid[b]) alloc_now[b*RdTrkPerBank+int'(alloc_idx[b])] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NumRdTrk; t++) trk_allocs[t] <= 0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (alloc_valid[b]) begin
          trk_line[b*RdTrkPerBank+int'(alloc_idx[b])] <= alloc_line[b];
          trk_allocs[b*RdTrkPerBank+int'(alloc_idx[b])] <= trk_allocs[b*RdTrkPerBank+int'(alloc_idx[b])] + 1;
        end
      end
    end
  end

  function automatic int flat_of(bank_t bank, rd_trk_t idx);
    return int'(bank) * RdTrkPerBank + int'(idx);
  endfunction

  // QUEUE ORDER
  // Drops of one cycle enter in lane order, and one is refused only when the queue has no room for it.
  for (genvar src = 1; src < 3; src++) begin : g_order
    a_push_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) in_push[src] |-> ((in_valid[src-1:0] & ~in_push[src-1:0]) == '0));
  end

  a_refused_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid & ~in_push) != '0 |-> int'($countones(in_push)) == int'(room));

  a_push_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (in_push & ~in_valid) == '0);

  // EXPECTED EVENTS
  // A tracker named busy at the check cannot be allocated before the push, so the model at the
  // push holds the line and allocation count of the check.
  expected_t queue[$];
  expected_t picked;
  logic      picked_realloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue.delete();
    end else begin
      if (pop && (queue.size() != 0)) picked <= queue.pop_front();
      for (int src = 0; src < 3; src++) begin
        if (in_push[src]) begin
          queue.push_back('{
              named: in_rd_named[src],
              err_class: in_class[src],
              cqid: in_cqid[src],
              line: in_rd_named[src] ? trk_line[flat_of(in_cqid[src][6+:BankW], in_cqid[src][RdTrkW-1:0])] : '0,
              allocs: in_rd_named[src] ? trk_allocs[flat_of(in_cqid[src][6+:BankW], in_cqid[src][RdTrkW-1:0])] : 0
          });
        end
      end
    end
  end

  a_pop_queued :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (queue.size() != 0));

  always_comb begin
    picked_realloc = picked.named &&
        ((trk_allocs[flat_of(picked.cqid[6+:BankW], picked.cqid[RdTrkW-1:0])] != picked.allocs) || alloc_now[flat_of(picked.cqid[6+:BankW], picked.cqid[RdTrkW-1:0])]);
  end

  // LOG OUTPUT
  expected_t                 logged   [PickToLog];
  logic      [PickToLog-1:0] logged_realloc;
  logic      [PickToLog-1:0] logged_any;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      logged_any <= '0;
    end else begin
      logged_any <= {logged_any[PickToLog-2:0], pick_valid};
    end
  end

  always_ff @(posedge clk) begin
    logged[0] <= picked;
    logged_realloc[0] <= picked_realloc;
    for (int stage = 1; stage < PickToLog; stage++) begin
      logged[stage] <= logged[stage-1];
      logged_realloc[stage] <= logged_realloc[stage-1];
    end
  end

  a_log_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == logged_any[PickToLog-1]);

  a_log_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_err.tag == logged[PickToLog-1].cqid) && (out_err.err_class == logged[PickToLog-1].err_class));

  a_log_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_unknown == logged_realloc[PickToLog-1]);

  a_log_rd_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && logged[PickToLog-1].named |-> (out_err.line == (out_unknown ? '0 : logged[PickToLog-1].line)));

endmodule

bind iny_h2d_err iny_h2d_err_chk #(
    .QueueCountW(QueueCountW)
) u_h2d_err_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc_valid(h2d_rt.alloc_valid),
    .alloc_idx  (h2d_rt.alloc_idx),
    .alloc_line (h2d_rt.alloc_line),
    .in_valid   (in_valid),
    .in_push    (in_push),
    .in_cqid    ('{in_entry[0].cqid, in_entry[1].cqid, in_entry[2].cqid}),
    .in_class   ('{in_entry[0].err_class, in_entry[1].err_class, in_entry[2].err_class}),
    .in_rd_named({in_entry[2].rd_named, in_entry[1].rd_named, in_entry[0].rd_named}),
    .room       (room),
    .pop        (pop),
    .pick_valid (pick_valid),
    .out_valid  (out_valid),
    .out_err    (out_err),
    .out_unknown(out_unknown)
);
