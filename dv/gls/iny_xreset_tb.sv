`timescale 1ns / 10ps

// AXI PORT
// Engines idle and ready for responses. Only the handshake outputs are watched.
`define INY_AXI_PORT(p) \
    .s``p``_axi_awvalid(1'b0), \
    .s``p``_axi_awready(axi_awready[p]), \
    .s``p``_axi_awid('0), \
    .s``p``_axi_awaddr('0), \
    .s``p``_axi_awlen('0), \
    .s``p``_axi_awsize('0), \
    .s``p``_axi_awburst('0), \
    .s``p``_axi_awlock(1'b0), \
    .s``p``_axi_awuser('0), \
    .s``p``_axi_wvalid(1'b0), \
    .s``p``_axi_wready(axi_wready[p]), \
    .s``p``_axi_wdata('0), \
    .s``p``_axi_wstrb('0), \
    .s``p``_axi_wlast(1'b0), \
    .s``p``_axi_bvalid(axi_bvalid[p]), \
    .s``p``_axi_bready(1'b1), \
    .s``p``_axi_bid(), \
    .s``p``_axi_bresp(), \
    .s``p``_axi_arvalid(1'b0), \
    .s``p``_axi_arready(axi_arready[p]), \
    .s``p``_axi_arid('0), \
    .s``p``_axi_araddr('0), \
    .s``p``_axi_arlen('0), \
    .s``p``_axi_arsize('0), \
    .s``p``_axi_arburst('0), \
    .s``p``_axi_arlock(1'b0), \
    .s``p``_axi_rvalid(axi_rvalid[p]), \
    .s``p``_axi_rready(1'b1), \
    .s``p``_axi_rid(), \
    .s``p``_axi_rdata(), \
    .s``p``_axi_rresp(), \
    .s``p``_axi_rlast()

`define INY_WATCH(index, signal) \
  assign watched[index] = signal; \
  initial watched_name[index] = `"signal`";

module iny_xreset_tb;

  localparam int unsigned NumPorts = 4;
  localparam int unsigned ResetCycles = 1;  // the minimum of the specification
  localparam int unsigned LinkUpCycle = 16;  // after rst_n rises
  localparam int unsigned SettleCycles = 1200;  // longer than the longest sweep of 1024 cycles
  localparam int unsigned NumWatched = 34;
  localparam int unsigned ReqCredits = 64;
  localparam int unsigned RspCredits = 8;
  localparam int unsigned DataCredits = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b0;

  logic [NumPorts-1:0] axi_awready;
  logic [NumPorts-1:0] axi_wready;
  logic [NumPorts-1:0] axi_bvalid;
  logic [NumPorts-1:0] axi_arready;
  logic [NumPorts-1:0] axi_rvalid;
  logic d2h_req0_valid;
  logic d2h_req1_valid;
  logic d2h_rsp_valid;
  logic d2h_data_valid;
  logic h2d_req_ready;
  logic h2d_req_credit_return;
  logic h2d_rsp_ready;
  logic [1:0] h2d_rsp_credit_return;
  logic h2d_data_ready;
  logic h2d_data_credit_return;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // DEVICE UNDER TEST
  // Every input other than clk, rst_n and link_up is held at a known idle value.
  iny_dcoh u_dut (
      .clk(clk),
      .rst_n(rst_n),
      `INY_AXI_PORT(0),
      `INY_AXI_PORT(1),
      `INY_AXI_PORT(2),
      `INY_AXI_PORT(3),
      .d2h_req0_valid(d2h_req0_valid),
      .d2h_req0_opcode(),
      .d2h_req0_cqid(),
      .d2h_req0_addr(),
      .d2h_req1_valid(d2h_req1_valid),
      .d2h_req1_opcode(),
      .d2h_req1_cqid(),
      .d2h_req1_addr(),
      .d2h_req_ready(1'b1),
      .d2h_req_credit_return('0),
      .d2h_rsp_valid(d2h_rsp_valid),
      .d2h_rsp_opcode(),
      .d2h_rsp_uqid(),
      .d2h_rsp_ready(1'b1),
      .d2h_rsp_credit_return(1'b0),
      .d2h_data_valid(d2h_data_valid),
      .d2h_data_uqid(),
      .d2h_data_data(),
      .d2h_data_byte_en(),
      .d2h_data_bogus(),
      .d2h_data_poison(),
      .d2h_data_ready(1'b1),
      .d2h_data_credit_return(1'b0),
      .h2d_req_valid(1'b0),
      .h2d_req_opcode('0),
      .h2d_req_uqid('0),
      .h2d_req_addr('0),
      .h2d_req_ready(h2d_req_ready),
      .h2d_req_credit_return(h2d_req_credit_return),
      .h2d_rsp0_valid(1'b0),
      .h2d_rsp0_opcode('0),
      .h2d_rsp0_cqid('0),
      .h2d_rsp0_go_state('0),
      .h2d_rsp0_uqid('0),
      .h2d_rsp1_valid(1'b0),
      .h2d_rsp1_opcode('0),
      .h2d_rsp1_cqid('0),
      .h2d_rsp1_go_state('0),
      .h2d_rsp1_uqid('0),
      .h2d_rsp_ready(h2d_rsp_ready),
      .h2d_rsp_credit_return(h2d_rsp_credit_return),
      .h2d_data_valid(1'b0),
      .h2d_data_cqid('0),
      .h2d_data_data('0),
      .h2d_data_poison(1'b0),
      .h2d_data_ready(h2d_data_ready),
      .h2d_data_credit_return(h2d_data_credit_return),
      .link_up(link_up),
      .apb_psel(1'b0),
      .apb_penable(1'b0),
      .apb_pwrite(1'b0),
      .apb_paddr('0),
      .apb_pwdata('0),
      .apb_pstrb('0),
      .apb_prdata(),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  // WATCHED OUTPUTS
  logic [NumWatched-1:0] watched;
  string watched_name[NumWatched];

  `INY_WATCH(0, axi_awready[0])
  `INY_WATCH(1, axi_wready[0])
  `INY_WATCH(2, axi_bvalid[0])
  `INY_WATCH(3, axi_arready[0])
  `INY_WATCH(4, axi_rvalid[0])
  `INY_WATCH(5, axi_awready[1])
  `INY_WATCH(6, axi_wready[1])
  `INY_WATCH(7, axi_bvalid[1])
  `INY_WATCH(8, axi_arready[1])
  `INY_WATCH(9, axi_rvalid[1])
  `INY_WATCH(10, axi_awready[2])
  `INY_WATCH(11, axi_wready[2])
  `INY_WATCH(12, axi_bvalid[2])
  `INY_WATCH(13, axi_arready[2])
  `INY_WATCH(14, axi_rvalid[2])
  `INY_WATCH(15, axi_awready[3])
  `INY_WATCH(16, axi_wready[3])
  `INY_WATCH(17, axi_bvalid[3])
  `INY_WATCH(18, axi_arready[3])
  `INY_WATCH(19, axi_rvalid[3])
  `INY_WATCH(20, d2h_req0_valid)
  `INY_WATCH(21, d2h_req1_valid)
  `INY_WATCH(22, d2h_rsp_valid)
  `INY_WATCH(23, d2h_data_valid)
  `INY_WATCH(24, h2d_req_ready)
  `INY_WATCH(25, h2d_req_credit_return)
  `INY_WATCH(26, h2d_rsp_ready)
  `INY_WATCH(27, h2d_rsp_credit_return[0])
  `INY_WATCH(28, h2d_rsp_credit_return[1])
  `INY_WATCH(29, h2d_data_ready)
  `INY_WATCH(30, h2d_data_credit_return)
  `INY_WATCH(31, apb_pready)
  `INY_WATCH(32, apb_pslverr)
  `INY_WATCH(33, irq)

  // CLOCK
  always #5 clk = ~clk;

  // CHECKS
  int unsigned unknown_cycles[NumWatched];
  int unsigned first_unknown[NumWatched];
  int unsigned failures = 0;
  int unsigned req_credits = 0;
  int unsigned rsp_credits = 0;
  int unsigned data_credits = 0;

  task automatic check_reset_values();
    for (int index = 0; index < NumWatched; index++) begin
      if (watched[index] !== 1'b0) begin
        $display("xreset: %s is %b at the end of reset, not 0", watched_name[index],
                 watched[index]);
        failures++;
      end
    end
  endtask

  task automatic check_known(int unsigned cycle);
    for (int index = 0; index < NumWatched; index++) begin
      if ($isunknown(watched[index])) begin
        if (unknown_cycles[index] == 0) first_unknown[index] = cycle;
        unknown_cycles[index]++;
      end
    end
  endtask

  initial begin
    foreach (unknown_cycles[index]) unknown_cycles[index] = 0;

    // RESET
    // Inputs change on the falling edge and outputs are sampled there.
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    check_reset_values();
    rst_n = 1'b1;

    // RECOVERY
    for (int unsigned cycle = 1; cycle <= SettleCycles; cycle++) begin
      @(negedge clk);
      if (cycle == LinkUpCycle) link_up = 1'b1;
      check_known(cycle);
      if (h2d_req_credit_return === 1'b1) req_credits++;
      if (!$isunknown(h2d_rsp_credit_return)) rsp_credits += h2d_rsp_credit_return;
      if (h2d_data_credit_return === 1'b1) data_credits++;
    end

    // REPORT
    for (int index = 0; index < NumWatched; index++) begin
      if (unknown_cycles[index] != 0) begin
        $display("xreset: %s unknown in %0d of %0d cycles after reset, first in cycle %0d",
                 watched_name[index], unknown_cycles[index], SettleCycles, first_unknown[index]);
        failures++;
      end
    end
    if (req_credits != ReqCredits || rsp_credits != RspCredits || data_credits != DataCredits) begin
      $display("xreset: H2D credits returned Req %0d Rsp %0d Data %0d, expected %0d %0d %0d",
               req_credits, rsp_credits, data_credits, ReqCredits, RspCredits, DataCredits);
      failures++;
    end
    $display("xreset: %0d outputs watched over %0d reset and %0d recovery cycles, %0d failures",
             NumWatched, ResetCycles, SettleCycles, failures);
    if (failures != 0) $fatal(1, "xreset: FAIL");
    $display("xreset: PASS");
    $finish;
  end

endmodule
