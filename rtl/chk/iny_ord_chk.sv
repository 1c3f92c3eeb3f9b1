// Assertions for the write ordering unit.
module iny_ord_chk
  import iny_pkg::*;
#(
    parameter int unsigned HitW  = 3,
    parameter int unsigned WeakW = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [NumPorts-1:0]                   open_valid,
    input burst_t                                        open_burst   [NumPorts],
    input burst_lines_t                                  open_lines   [NumPorts],
    input logic         [NumPorts-1:0]                   weak_issue,
    input burst_lines_t                                  remaining    [NumPorts][WrBurstDepth],
    input logic         [    HitW-1:0]                   hits_q       [NumPorts][WrBurstDepth],
    input logic         [NumPorts-1:0][WrBurstDepth-1:0] done_pending,
    input logic         [NumPorts-1:0][WrBurstDepth-1:0] done_grant,
    input logic         [   WeakW-1:0]                   weak_count   [NumPorts],
    input logic         [    HitW-1:0]                   weak_hits    [NumPorts],
    input logic         [NumPorts-1:0]                   weak_pending,
    input logic         [NumPorts-1:0]                   weak_orphaned
);

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    a_open_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      open_valid[p] |-> (remaining[p][open_burst[p]] == '0) && !done_pending[p][open_burst[p]]);

    a_open_lines :
    assert property (@(posedge clk) disable iff (!rst_n) open_valid[p] |-> (open_lines[p] != '0));

    a_done_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_grant[p]));

    // A weak completion always follows its issue by many cycles.
    a_weak_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (WeakW + 1)'(weak_hits[p]) <= (WeakW + 1)'(weak_count[p]) + (WeakW + 1)'(weak_issue[p]));

    a_orphan_holds_fence :
    assert property (@(posedge clk) disable iff (!rst_n) weak_orphaned[p] |-> weak_pending[p]);

    a_weak_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) weak_count[p] != '1);

    for (genvar s = 0; s < WrBurstDepth; s++) begin : g_slot
      a_no_extra_completion :
      assert property (@(posedge clk) disable iff (!rst_n) burst_lines_t'(hits_q[p][s]) <= remaining[p][s]);
    end
  end

endmodule

bind iny_ord iny_ord_chk #(
    .HitW (HitW),
    .WeakW(WeakW)
) u_ord_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .open_valid   (ord.open_valid),
    .open_burst   (ord.open_burst),
    .open_lines   (ord.open_lines),
    .weak_issue   (ord.weak_issue),
    .remaining    (remaining),
    .hits_q       (hits_q),
    .done_pending (done_pending),
    .done_grant   (done_grant),
    .weak_count   (weak_count),
    .weak_hits    (weak_hits),
    .weak_pending (ord.weak_pending),
    .weak_orphaned(ord.weak_orphaned)
);
