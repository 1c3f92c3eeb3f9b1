// Assertions for every iny_data_bank instance.
module iny_data_chk
  import iny_pkg::*;
#(
    parameter int unsigned OutDepth   = 4,
    parameter int unsigned OutCountW  = 3,
    parameter int unsigned ArrayAddrW = 12,
    parameter int unsigned ArrayW     = 576
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  op_valid,
    input logic                  op_credit,
    input logic                  head_valid,
    input logic                  wbuf_req,
    input logic                  wbuf_gnt,
    input logic                  free_req,
    input logic                  free_gnt,
    input logic                  array_read,
    input logic [ArrayAddrW-1:0] read_addr,
    input logic                  request_read,
    input logic                  request_write,
    input logic [ArrayAddrW-1:0] request_addr,
    input logic                  write_valid,
    input logic                  decode_write,
    input logic [ArrayAddrW-1:0] decode_addr,
    input logic                  merge_write,
    input logic [ArrayAddrW-1:0] merge_addr,
    input logic [ OutCountW-1:0] out_reserved,
    input logic                  out_port_valid,
    input logic                  out_wt_valid,
    input logic                  out_snp_valid,
    input logic                  out_pop,
    input logic                  ecc_corrected,
    input logic                  ecc_error,
    input logic                  inject,
    input logic                  inject_ready,
    input logic                  write_inject,
    input logic [    ArrayW-1:0] write_word,
    input logic [    ArrayW-1:0] array_wdata
);

  localparam int unsigned QueueCountW = $clog2(DataQueueDepth + 1);

  // QUEUE CREDITS
  logic [QueueCountW-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + QueueCountW'(op_valid) - QueueCountW'(op_credit);
    end
  end

  a_queue_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (queued < QueueCountW'(DataQueueDepth)) || op_credit);

  a_credit_from_entry :
  assert property (@(posedge clk) disable iff (!rst_n) op_credit |-> head_valid);

  // FETCH GRANTS
  a_wbuf_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wbuf_gnt |-> wbuf_req);

  a_free_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) free_gnt |-> free_req);

  // ARRAY PORT
  a_one_array_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(array_read && write_valid));

  // The array request is registered a cycle ahead, so an issued read must have been requested.
  a_read_requested :
  assert property (@(posedge clk) disable iff (!rst_n) array_read |-> $past(
      request_read && !request_write
  ) && ($past(
      request_addr
  ) == read_addr));

  a_read_not_past_write :
  assert property (@(posedge clk) disable iff (!rst_n) array_read |->
      !(decode_write && (decode_addr == read_addr)) && !(merge_write && (merge_addr == read_addr)));

  // OUTPUT QUEUE
  a_out_reserved_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_reserved <= OutCountW'(OutDepth));

  a_out_one_destination :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {out_port_valid, out_wt_valid, out_snp_valid}
  ));

  a_out_pop_needs_line :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> (out_port_valid || out_wt_valid || out_snp_valid));

  // ECC EVENTS
  a_ecc_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) !(ecc_corrected && ecc_error));

  // ECC INJECTION
  a_inject_on_line_write :
  assert property (@(posedge clk) disable iff (!rst_n) inject |-> inject_ready);

  a_inject_reaches_write :
  assert property (@(posedge clk) disable iff (!rst_n) inject |=> write_valid && write_inject);

  a_inject_only_granted :
  assert property (@(posedge clk) disable iff (!rst_n) write_inject |-> $past(inject));

  a_write_clean_unless_injected :
  assert property (@(posedge clk) disable iff (!rst_n) (write_valid && !write_inject) |-> (array_wdata == write_word));

  a_inject_two_bits_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) write_inject |-> ($countones(
      array_wdata ^ write_word
  ) <= 2));

endmodule

bind iny_data_bank iny_data_chk #(
    .OutDepth  (OutDepth),
    .OutCountW (OutCountW),
    .ArrayAddrW(ArrayAddrW),
    .ArrayW    (ArrayW)
) u_data_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .op_valid      (op_valid),
    .op_credit     (op_credit),
    .head_valid    (head_valid),
    .wbuf_req      (wbuf_req),
    .wbuf_gnt      (wbuf_gnt),
    .free_req      (free_req),
    .free_gnt      (free_gnt),
    .array_read    (array_read),
    .read_addr     (head_ctl.addr),
    .request_read  (request_read),
    .request_write (request_write),
    .request_addr  (request_addr),
    .write_valid   (write_valid),
    .decode_write  (decode_valid && decode_ctl.writes_array),
    .decode_addr   (decode_ctl.addr),
    .merge_write   (merge_valid && merge_ctl.writes_array),
    .merge_addr    (merge_ctl.addr),
    .out_reserved  (out_reserved),
    .out_port_valid(out_port_valid),
    .out_wt_valid  (out_wt_valid),
    .out_snp_valid (out_snp_valid),
    .out_pop       (out_pop),
    .ecc_corrected (ecc_corrected),
    .ecc_error     (ecc_error),
    .inject        (inject),
    .inject_ready  (inject_ready),
    .write_inject  (write_inject),
    .write_word    (write_word),
    .array_wdata   (array_wdata)
);
