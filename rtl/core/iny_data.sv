// Data unit: four array banks, write-buffer read arbitration and the return network.
module iny_data
  import iny_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          iny_dataop_if.databank  dataop,
          iny_wbuf_if.databank    wbuf,
          iny_rdret_if.databank   rdret,
          iny_fill_if.databank    fill,
          iny_linebuf_if.databank wtbuf,
          iny_linebuf_if.databank snpbuf,
          iny_csr_if.unit         csr,
          iny_event_if.databank   events
);

  localparam int unsigned IdxW = RobW;
  localparam int unsigned ArrayAddrW = SetW + WayW;

  if (WrTrkW > IdxW || SnpTrkW > IdxW) begin : g_bad_idx
    $error("iny_data carries tracker indices in a reorder-slot field");
  end

  // BANK SIGNALS
  logic       [      NumBanks-1:0] bank_wbuf_req;
  port_t                           bank_wbuf_port     [NumBanks];
  wbuf_idx_t                       bank_wbuf_idx      [NumBanks];
  logic       [      NumBanks-1:0] bank_wbuf_gnt;
  logic       [      NumBanks-1:0] bank_free_req;
  port_t                           bank_free_port     [NumBanks];
  wbuf_idx_t                       bank_free_idx      [NumBanks];
  logic       [      NumBanks-1:0] bank_free_gnt;
  logic       [      NumBanks-1:0] bank_port_valid;
  logic       [      NumBanks-1:0] bank_wt_valid;
  logic       [      NumBanks-1:0] bank_snp_valid;
  port_t                           bank_out_port      [NumBanks];
  logic       [          IdxW-1:0] bank_out_idx       [NumBanks];
  line_data_t                      bank_out_data      [NumBanks];
  line_strb_t                      bank_out_byte_en   [NumBanks];
  logic       [      NumBanks-1:0] bank_out_error;
  logic       [      NumBanks-1:0] bank_out_poison;
  logic       [      NumBanks-1:0] bank_out_pop;
  logic       [      NumBanks-1:0] bank_ecc_corrected;
  logic       [      NumBanks-1:0] bank_ecc_error;
  line_addr_t                      bank_ecc_line      [NumBanks];
  logic       [      NumBanks-1:0] bank_inject_ready;
  logic       [    ArrayAddrW-1:0] bank_inject_addr   [NumBanks];
  logic       [      NumBanks-1:0] inject_grant;
  logic       [StoredLineBits-1:0] inject_flip;

  // BANKS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    iny_data_bank #(
        .IdxW(IdxW)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .op_valid      (dataop.valid[bank]),
        .op            (dataop.op[bank]),
        .op_credit     (dataop.credit[bank]),
        .wbuf_req      (bank_wbuf_req[bank]),
        .wbuf_port     (bank_wbuf_port[bank]),
        .wbuf_idx      (bank_wbuf_idx[bank]),
        .wbuf_gnt      (bank_wbuf_gnt[bank]),
        .wbuf_rd_data  (wbuf.rd_data),
        .wbuf_rd_strb  (wbuf.rd_strb),
        .free_req      (bank_free_req[bank]),
        .free_port     (bank_free_port[bank]),
        .free_idx      (bank_free_idx[bank]),
        .free_gnt      (bank_free_gnt[bank]),
        .fill_rd_valid (fill.rd_valid[bank]),
        .fill_rd_idx   (fill.rd_idx[bank]),
        .fill_rd_data  (fill.rd_data[bank]),
        .out_port_valid(bank_port_valid[bank]),
        .out_wt_valid  (bank_wt_valid[bank]),
        .out_snp_valid (bank_snp_valid[bank]),
        .out_port      (bank_out_port[bank]),
        .out_idx       (bank_out_idx[bank]),
        .out_data      (bank_out_data[bank]),
        .out_byte_en   (bank_out_byte_en[bank]),
        .out_error     (bank_out_error[bank]),
        .out_poison    (bank_out_poison[bank]),
        .out_pop       (bank_out_pop[bank]),
        .ecc_corrected (bank_ecc_corrected[bank]),
        .ecc_error     (bank_ecc_error[bank]),
        .ecc_line      (bank_ecc_line[bank]),
        .inject_ready  (bank_inject_ready[bank]),
        .inject_addr   (bank_inject_addr[bank]),
        .inject        (inject_grant[bank]),
        .inject_flip   (inject_flip)
    );
  end

  // WRITE-BUFFER READS AND RELEASES
  // One read and one release per port per cycle, banks round robin.
  logic [NumBanks-1:0] wbuf_request[NumPorts];
  logic [NumBanks-1:0] wbuf_grant  [NumPorts];
  logic [NumBanks-1:0] free_request[NumPorts];
  logic [NumBanks-1:0] free_grant  [NumPorts];

  for (genvar port = 0; port < NumPorts; port++) begin : g_wbuf_port
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_request
      assign wbuf_request[port][bank] = bank_wbuf_req[bank] && (bank_wbuf_port[bank] == port_t'(port));
      assign free_request[port][bank] = bank_free_req[bank] && (bank_free_port[bank] == port_t'(port));
    end

    iny_rr_arb #(
        .Width(NumBanks)
    ) u_wbuf_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(wbuf_request[port]),
        .advance(1'b1),
        .grant  (wbuf_grant[port])
    );

    iny_rr_arb #(
        .Width(NumBanks)
    ) u_free_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(free_request[port]),
        .advance(1'b1),
        .grant  (free_grant[port])
    );

  end

  logic      [NumPorts-1:0] wbuf_rd_valid;
  wbuf_idx_t                wbuf_rd_idx     [NumPorts];
  logic      [NumPorts-1:0] wbuf_free_valid;
  wbuf_idx_t                wbuf_free_idx   [NumPorts];

  always_comb begin
    bank_wbuf_gnt = '0;
    bank_free_gnt = '0;
    for (int port = 0; port < NumPorts; port++) begin
      wbuf_rd_valid[port] = |wbuf_request[port];
      wbuf_free_valid[port] = |free_request[port];
      wbuf_rd_idx[port] = '0;
      wbuf_free_idx[port] = '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (wbuf_grant[port][bank]) wbuf_rd_idx[port] = bank_wbuf_idx[bank];
        if (free_grant[port][bank]) wbuf_free_idx[port] = bank_free_idx[bank];
      end
      bank_wbuf_gnt |= wbuf_grant[port];
      bank_free_gnt |= free_grant[port];
    end
  end

  // Every data-op read is the last use of its write-buffer line.
  assign wbuf.rd_valid = wbuf_rd_valid;
  assign wbuf.rd_idx = wbuf_rd_idx;
  assign wbuf.rd_release = wbuf_rd_valid;
  assign wbuf.free_valid = wbuf_free_valid;
  assign wbuf.free_idx = wbuf_free_idx;

  // RETURN NETWORK
  // Each bank offers one line to one destination, so a bank is popped by at most one grant.
  logic [NumBanks-1:0] port_request[NumPorts];
  logic [NumBanks-1:0] port_grant  [NumPorts];
  logic [NumBanks-1:0] wt_grant;
  logic [NumBanks-1:0] snp_grant;

  for (genvar port = 0; port < NumPorts; port++) begin : g_return_port
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_request
      assign port_request[port][bank] = bank_port_valid[bank] && (bank_out_port[bank] == port_t'(port));
    end

    iny_rr_arb #(
        .Width(NumBanks)
    ) u_return_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(port_request[port]),
        .advance(1'b1),
        .grant  (port_grant[port])
    );

  end

  logic       [NumPorts-1:0] return_valid;
  rob_slot_t                 return_slot  [NumPorts];
  line_data_t                return_data  [NumPorts];
  logic       [NumPorts-1:0] return_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        return_valid[port] <= |port_request[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (port_grant[port][bank]) begin
          return_slot[port]  <= rob_slot_t'(bank_out_idx[bank]);
          return_data[port]  <= bank_out_data[bank];
          return_error[port] <= bank_out_error[bank];
        end
      end
    end
  end

  assign rdret.valid = return_valid;
  assign rdret.slot  = return_slot;
  assign rdret.data  = return_data;
  assign rdret.error = return_error;

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_wt_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(bank_wt_valid),
      .advance(1'b1),
      .grant  (wt_grant)
  );

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_snp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(bank_snp_valid),
      .advance(1'b1),
      .grant  (snp_grant)
  );

  logic       wt_valid;
  wr_trk_t    wt_idx;
  line_data_t wt_data;
  line_strb_t wt_byte_en;
  logic       wt_poison;
  logic       snp_valid;
  snp_trk_t   snp_idx;
  line_data_t snp_data;
  logic       snp_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_valid  <= 1'b0;
      snp_valid <= 1'b0;
    end else begin
      wt_valid  <= |bank_wt_valid;
      snp_valid <= |bank_snp_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (wt_grant[bank]) begin
        wt_idx     <= wr_trk_t'(bank_out_idx[bank]);
        wt_data    <= bank_out_data[bank];
        wt_byte_en <= bank_out_byte_en[bank];
        wt_poison  <= bank_out_poison[bank];
      end
      if (snp_grant[bank]) begin
        snp_idx    <= snp_trk_t'(bank_out_idx[bank]);
        snp_data   <= bank_out_data[bank];
        snp_poison <= bank_out_poison[bank];
      end
    end
  end

  assign wtbuf.valid = wt_valid;
  assign wtbuf.idx = wt_idx;
  assign wtbuf.data = wt_data;
  assign wtbuf.byte_en = wt_byte_en;
  assign wtbuf.poison = wt_poison;
  assign snpbuf.valid = snp_valid;
  assign snpbuf.idx = snp_idx;
  assign snpbuf.data = snp_data;
  assign snpbuf.byte_en = '1;
  assign snpbuf.poison = snp_poison;

  always_comb begin
    bank_out_pop = wt_grant | snp_grant;
    for (int port = 0; port < NumPorts; port++) begin
      bank_out_pop |= port_grant[port];
    end
  end

  // ECC EVENTS
  // Each bank drives its own error lane, so an uncorrectable event never waits and none is lost
  // when several banks report every cycle.
  logic       [NumBanks-1:0] err_valid;
  err_event_t                err_event     [NumBanks];
  logic       [NumBanks-1:0] ecc_corrected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected <= '0;
      err_valid     <= '0;
    end else begin
      ecc_corrected <= bank_ecc_corrected;
      err_valid     <= bank_ecc_error;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (bank_ecc_error[bank]) begin
        err_event[bank].err_class <= ERR_ECC_UNCORRECTABLE;
        err_event[bank].tag       <= '0;
        err_event[bank].line      <= bank_ecc_line[bank];
      end
    end
  end

  // ECC INJECTION
  // The CSR fields are registered before use, so the flip mask and the location compare start
  // from flops. After an injection the arming is spent until ARM is seen low, whatever the
  // latency of the clear in the register block.
  logic                       inject_arm;
  logic                       inject_match_location;
  bank_t                      inject_bank;
  logic  [    ArrayAddrW-1:0] inject_location;
  logic  [StoredLineBits-1:0] next_flip;
  logic                       inject_spent;
  logic                       inject_armed;
  logic  [      NumBanks-1:0] inject_match;
  logic  [      NumBanks-1:0] ecc_injected;

  always_comb begin
    for (int bit_index = 0; bit_index < StoredLineBits; bit_index++) begin
      next_flip[bit_index] = (csr.ctrl.ecc_inject.bit_a == StoredBitW'(bit_index)) ||
          (csr.ctrl.ecc_inject.two_bits && (csr.ctrl.ecc_inject.bit_b == StoredBitW'(bit_index)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm            <= 1'b0;
      inject_match_location <= 1'b0;
      inject_spent          <= 1'b0;
      ecc_injected          <= '0;
    end else begin
      inject_arm            <= csr.ctrl.ecc_inject.arm;
      inject_match_location <= csr.ctrl.ecc_inject.match_location;
      ecc_injected          <= inject_grant;
      if (inject_grant != '0) begin
        inject_spent <= 1'b1;
      end else if (!inject_arm) begin
        inject_spent <= 1'b0;
      end
    end
  end

  // Hold the mask through the granted write, which reaches the array a cycle later.
  always_ff @(posedge clk) begin
    inject_bank     <= csr.ctrl.ecc_inject.bank;
    inject_location <= {csr.ctrl.ecc_inject.set, csr.ctrl.ecc_inject.way};
    if (inject_grant == '0) inject_flip <= next_flip;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_inject
    logic at_location;

    assign at_location = (inject_bank == bank_t'(bank)) && (bank_inject_addr[bank] == inject_location);
    assign inject_match[bank] = bank_inject_ready[bank] && (!inject_match_location || at_location);
  end

  // Lowest matching bank takes the arming.
  assign inject_armed = inject_arm && !inject_spent;
  assign inject_grant = inject_armed ? (inject_match & (~inject_match + NumBanks'(1))) : '0;

  assign events.ecc_corrected = ecc_corrected;
  assign events.ecc_injected = ecc_injected;
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_err_lane
    assign events.err_valid[ErrSrcData+bank] = err_valid[bank];
    assign events.err[ErrSrcData+bank] = err_event[bank];
  end

endmodule
