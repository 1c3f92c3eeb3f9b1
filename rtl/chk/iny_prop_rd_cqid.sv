// Read CQID property: no CQID is sent again before its last H2D message.
module iny_prop_rd_cqid
  import iny_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           abort,
    input logic                           req_valid,
    input logic                           req_ready,
    input d2h_req_op_e                    req_opcode,
    input cqid_t                          req_cqid,
    input logic        [             1:0] rsp_valid,
    input rd_trk_t                        rsp_idx   [2],
    input logic                           data_valid,
    input rd_trk_t                        data_idx,
    input logic        [RdTrkPerBank-1:0] busy
);

  typedef logic [RdTrkPerBank-1:0] trk_vec_t;

  logic     req_fire;
  rd_trk_t  req_trk;
  trk_vec_t open;
  trk_vec_t got_go;
  trk_vec_t got_data;
  trk_vec_t no_data;
  trk_vec_t go_now;
  trk_vec_t data_now;
  trk_vec_t last;

  assign req_fire = req_valid && req_ready;
  assign req_trk  = rd_trk_t'(req_cqid[RdTrkW-1:0]);

  always_comb begin
    go_now   = '0;
    data_now = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane]) go_now[rsp_idx[lane]] = 1'b1;
    end
    if (data_valid) data_now[data_idx] = 1'b1;
    last = open & (got_go | go_now) & (got_data | data_now | no_data);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      open     <= '0;
      got_go   <= '0;
      got_data <= '0;
      no_data  <= '0;
    end else begin
      got_go   <= got_go | go_now;
      got_data <= got_data | data_now;
      open     <= open & ~last;
      if (req_fire) begin
        open[req_trk]     <= 1'b1;
        got_go[req_trk]   <= 1'b0;
        got_data[req_trk] <= 1'b0;
        no_data[req_trk]  <= (req_opcode == D2H_RD_OWN_NO_DATA);
      end
    end
  end

  p_rd_cqid_once :
  assert property (@(posedge clk) disable iff (!rst_n || abort) req_fire |-> !open[req_trk]);

  p_rd_cqid_bank :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   req_fire |-> (req_cqid[CqidW-1:8] == '0) && (req_cqid[6+:BankW] == bank_t'(Bank)));

  p_rd_cqid_busy :
  assert property (@(posedge clk) disable iff (!rst_n || abort) req_fire |=> busy[$past(req_trk)]);

endmodule

bind iny_mshr_bank iny_prop_rd_cqid #(
    .Bank(Bank)
) u_prop_rd_cqid (
    .clk       (clk),
    .rst_n     (rst_n),
    .abort     (abort),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_opcode(req.opcode),
    .req_cqid  (req.cqid),
    .rsp_valid (rsp_valid),
    .rsp_idx   (rsp_idx),
    .data_valid(data_valid),
    .data_idx  (data_idx),
    .busy      (busy)
);
