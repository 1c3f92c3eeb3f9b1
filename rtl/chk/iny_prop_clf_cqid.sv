// CLFlush and CacheFlushed CQID property: no CQID is sent again before its GO-I.
module iny_prop_clf_cqid
  import iny_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           link_active,
    input logic           req_valid,
    input logic           req_ready,
    input cqid_t          req_cqid,
    input logic     [1:0] rsp_valid,
    input logic     [1:0] rsp_cache_flushed,
    input clf_trk_t       rsp_idx          [2]
);

  localparam int unsigned NumCqid = NumClfTrk + 1;
  localparam int unsigned SlotW = $clog2(NumCqid);

  logic               req_fire;
  logic [  SlotW-1:0] req_slot;
  logic [NumCqid-1:0] open;
  logic [NumCqid-1:0] go_now;

  assign req_fire = req_valid && req_ready;
  assign req_slot = SlotW'(req_cqid - cqid_t'(CqidClfBase));

  always_comb begin
    go_now = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane]) go_now[rsp_cache_flushed[lane]?SlotW'(NumClfTrk) : SlotW'(rsp_idx[lane])] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      open <= '0;
    end else begin
      open <= open & ~go_now;
      if (req_fire) open[req_slot] <= 1'b1;
    end
  end

  p_clf_cqid_once :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active) req_fire |-> !open[req_slot]);

  p_clf_cqid_range :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   req_fire |-> (req_cqid >= cqid_t'(CqidClfBase)) && (req_cqid <= cqid_t'(CqidCacheFlushed)));

endmodule

bind iny_clflush iny_prop_clf_cqid u_prop_clf_cqid (
    .clk              (clk),
    .rst_n            (rst_n),
    .link_active      (link_active),
    .req_valid        (req_valid),
    .req_ready        (req_ready),
    .req_cqid         (req.cqid),
    .rsp_valid        (rsp_valid),
    .rsp_cache_flushed(rsp_cache_flushed),
    .rsp_idx          (rsp_idx)
);
