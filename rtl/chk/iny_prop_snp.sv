// The snoop trackers' share of the snoop latency bound, for a snoop that arrives with none in flight.
module iny_prop_snp
  import iny_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         link_active,
    input logic                         accept,
    input snp_trk_t                     accept_idx,
    input line_addr_t                   accept_line,
    input uqid_t                        accept_uqid,
    input logic          [NumBanks-1:0] op_valid,
    input snoop_op_t                    op          [NumBanks],
    input logic          [NumBanks-1:0] result_valid,
    input snoop_result_t                result      [NumBanks],
    input logic                         rsp_valid,
    input uqid_t                        rsp_uqid,
    input logic                         rsp_ready
);

  localparam int unsigned QueueDelay = 2;  // H2D Rsp apply delay and the bank queue register
  localparam int unsigned CountW = SnpTrkW + 1;

  logic                  rsp_fire;
  logic                  alone;
  logic     [CountW-1:0] in_flight;
  logic                  watch;
  snp_trk_t              watch_idx;
  bank_t                 watch_bank;
  uqid_t                 watch_uqid;
  logic                  watch_result;

  assign rsp_fire = rsp_valid && rsp_ready;
  assign alone = accept && (in_flight == '0);

  always_comb begin
    watch_result = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      if (result_valid[b] && (result[b].snp_trk == watch_idx)) watch_result = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      in_flight <= '0;
      watch     <= 1'b0;
    end else begin
      in_flight <= in_flight + CountW'(accept) - CountW'(rsp_fire);
      if (alone) begin
        watch <= 1'b1;
      end else if (rsp_fire && (rsp_uqid == watch_uqid)) begin
        watch <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alone) begin
      watch_idx  <= accept_idx;
      watch_bank <= bank_of(accept_line);
      watch_uqid <= accept_uqid;
    end
  end

  // A lone snoop reaches the head of its bank queue after the apply delay.
  p_snoop_to_bank :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   alone |-> ##QueueDelay op_valid[watch_bank] && (op[watch_bank].snp_trk == watch_idx));

  // Its S3 result is offered on D2H Rsp the next cycle.
  p_result_to_rsp :
  assert property (@(posedge clk) disable iff (!rst_n || !link_active)
                   watch && watch_result && (in_flight == CountW'(1)) |=> rsp_valid && (rsp_uqid == watch_uqid));

endmodule

bind iny_snp iny_prop_snp u_prop_snp (
    .clk         (clk),
    .rst_n       (rst_n),
    .link_active (csr.link_active),
    .accept      (accept_legal),
    .accept_idx  (free_idx),
    .accept_line (h2d_req_addr),
    .accept_uqid (h2d_req_uqid),
    .op_valid    (snp.op_valid),
    .op          (snp.op),
    .result_valid(snp.result_valid),
    .result      (snp.result),
    .rsp_valid   (d2h.rsp_valid),
    .rsp_uqid    (d2h.rsp.uqid),
    .rsp_ready   (d2h.rsp_ready)
);
