// One AXI4 engine port: bursts into line operations, write buffer, reorder buffer, R and B.
module iny_axi_in
  import iny_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            awvalid,
    output logic                            awready,
    input  axi_id_t                         awid,
    input  logic              [  AddrW-1:0] awaddr,
    input  logic              [AxiLenW-1:0] awlen,
    input  logic              [        2:0] awsize,
    input  logic              [        1:0] awburst,
    input  logic                            awlock,
    input  logic              [        1:0] awuser,
    input  logic                            wvalid,
    output logic                            wready,
    input  line_data_t                      wdata,
    input  line_strb_t                      wstrb,
    input  logic                            wlast,
    output logic                            bvalid,
    input  logic                            bready,
    output axi_id_t                         bid,
    output logic              [        1:0] bresp,
    input  logic                            arvalid,
    output logic                            arready,
    input  axi_id_t                         arid,
    input  logic              [  AddrW-1:0] araddr,
    input  logic              [AxiLenW-1:0] arlen,
    input  logic              [        2:0] arsize,
    input  logic              [        1:0] arburst,
    input  logic                            arlock,
    output logic                            rvalid,
    input  logic                            rready,
    output axi_id_t                         rid,
    output line_data_t                      rdata,
    output logic              [        1:0] rresp,
    output logic                            rlast,
           iny_lineop_if.port               lineop,
           iny_wbuf_if.port                 wbuf,
           iny_rdret_if.port                rdret,
           iny_ord_if.port                  ord,
           iny_csr_if.unit                  csr
);

  // Exclusive accesses complete as normal accesses with OKAY, which tells the master the exclusive
  // failed. The lock bits and WLAST carry no information the walkers need, and the checker looks
  // at WLAST.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = awlock ^ arlock ^ wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // READ SIDE
  logic read_valid;
  logic read_ready;
  line_addr_t read_line;
  rob_slot_t read_slot;

  iny_axi_in_rd u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .ports_open (csr.ports_open),
      .arvalid    (arvalid),
      .arready    (arready),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rdret_valid(rdret.valid[Port]),
      .rdret_slot (rdret.slot[Port]),
      .rdret_data (rdret.data[Port]),
      .rdret_error(rdret.error[Port]),
      .issue_valid(read_valid),
      .issue_line (read_line),
      .issue_slot (read_slot),
      .issue_ready(read_ready)
  );

  // WRITE SIDE
  logic write_valid;
  logic write_ready;
  line_addr_t write_line;
  logic write_full;
  wr_class_e write_class;
  wbuf_idx_t write_wbuf_idx;
  burst_t write_burst;
  axi_id_t write_id;

  iny_axi_in_wr u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .ports_open     (csr.ports_open),
      .awvalid        (awvalid),
      .awready        (awready),
      .awid           (awid),
      .awaddr         (awaddr),
      .awlen          (awlen),
      .awsize         (awsize),
      .awburst        (awburst),
      .awuser         (awuser),
      .wvalid         (wvalid),
      .wready         (wready),
      .wdata          (wdata),
      .wstrb          (wstrb),
      .bvalid         (bvalid),
      .bready         (bready),
      .bid            (bid),
      .bresp          (bresp),
      .wbuf_rd_valid  (wbuf.rd_valid[Port]),
      .wbuf_rd_idx    (wbuf.rd_idx[Port]),
      .wbuf_rd_release(wbuf.rd_release[Port]),
      .wbuf_rd_data   (wbuf.rd_data[Port]),
      .wbuf_rd_strb   (wbuf.rd_strb[Port]),
      .wbuf_free_valid(wbuf.free_valid[Port]),
      .wbuf_free_idx  (wbuf.free_idx[Port]),
      .open_valid     (ord.open_valid[Port]),
      .open_burst     (ord.open_burst[Port]),
      .open_lines     (ord.open_lines[Port]),
      .done_valid     (ord.done_valid[Port]),
      .done_burst     (ord.done_burst[Port]),
      .done_error     (ord.done_error[Port]),
      .seg_valid      (write_valid),
      .seg_ready      (write_ready),
      .seg_line       (write_line),
      .seg_full       (write_full),
      .seg_class      (write_class),
      .seg_wbuf_idx   (write_wbuf_idx),
      .seg_burst      (write_burst),
      .seg_id         (write_id)
  );

  // ORDERED-ID FENCE
  // A weak op still in the output queue, or taken last cycle, is not yet counted in weak_pending,
  // so it also holds an ordered write.
  logic out_valid;
  line_op_t out_op;
  logic out_take;
  logic out_ready;
  logic out_full;
  logic weak_issue_q;
  logic [1:0] weak_queued;
  logic weak_recent;
  logic write_fenced;
  logic write_eligible;
  logic pick_read;
  logic pick_write;
  lop_kind_e write_kind;

  assign out_take = out_valid && out_ready;
  assign weak_recent = weak_issue_q || (weak_queued != '0);
  assign write_fenced = csr.ctrl.ordered_mask[Port][write_id] && (ord.weak_pending[Port] || weak_recent);
  assign write_eligible = write_valid && !write_fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weak_issue_q <= 1'b0;
      weak_queued  <= '0;
    end else begin
      weak_issue_q <= ord.weak_issue[Port];
      weak_queued  <= weak_queued + 2'(pick_write && (write_kind == LOP_WR_WEAK)) - 2'(ord.weak_issue[Port]);
    end
  end

  assign ord.weak_issue[Port] = out_take && (out_op.kind == LOP_WR_WEAK);

  // LINE OP SELECT
  // Reads and writes alternate when both wait. The whole-cache flush holds new line operations.
  // Two output entries keep the bank grant off the selection path.
  logic out_load;
  logic prefer_write;
  line_op_t read_op;
  line_op_t write_op;
  line_op_t pick_op;

  assign out_load = !out_full && !csr.flush_hold;
  assign pick_write = out_load && write_eligible && (prefer_write || !read_valid);
  assign pick_read = out_load && read_valid && !pick_write;
  assign read_ready = pick_read;
  assign write_ready = pick_write;

  always_comb begin
    unique case (write_class)
      WR_CLASS_OWN: write_kind = LOP_WR_OWN;
      WR_CLASS_WEAK: write_kind = LOP_WR_WEAK;
      WR_CLASS_STRONG: write_kind = LOP_WR_STRONG;
      default: write_kind = LOP_FLUSH;
    endcase
  end

  assign read_op = '{
          kind: LOP_READ,
          line: read_line,
          full: 1'b0,
          port: port_t'(Port),
          rob_slot: read_slot,
          wbuf_idx: '0,
          burst: '0
      };

  assign write_op = '{
          kind: write_kind,
          line: write_line,
          full: write_full,
          port: port_t'(Port),
          rob_slot: '0,
          wbuf_idx: (write_class == WR_CLASS_FLUSH) ? '0 : write_wbuf_idx,
          burst: write_burst
      };

  assign pick_op = pick_read ? read_op : write_op;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_write <= 1'b0;
    end else if (pick_read) begin
      prefer_write <= 1'b1;
    end else if (pick_write) begin
      prefer_write <= 1'b0;
    end
  end

  // OUTPUT QUEUE
  iny_fifo #(
      .Depth(2),
      .Width($bits(line_op_t))
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pick_read || pick_write),
      .push_data(pick_op),
      .pop      (out_take),
      .head     (out_op),
      .not_empty(out_valid),
      .full     (out_full),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // LANE STEERING
  localparam int unsigned ReadLane = 2 * Port;
  localparam int unsigned WriteLane = 2 * Port + 1;

  bank_t out_bank;
  logic out_is_read;

  assign out_bank = bank_of(out_op.line);
  assign out_is_read = (out_op.kind == LOP_READ);
  assign out_ready = lineop.ready[out_bank][out_is_read ? ReadLane : WriteLane];

  for (genvar b = 0; b < NumBanks; b++) begin : g_lane
    assign lineop.valid[b][ReadLane] = out_valid && out_is_read && (out_bank == bank_t'(b));
    assign lineop.valid[b][WriteLane] = out_valid && !out_is_read && (out_bank == bank_t'(b));
    assign lineop.op[b][ReadLane] = out_op;
    assign lineop.op[b][WriteLane] = out_op;
  end

endmodule
