// Assertions for the ECC injection and the ECC error lanes of iny_data.
module iny_data_inject_chk
  import iny_pkg::*;
#(
    parameter int unsigned ArrayAddrW = 12
) (
    input logic                             clk,
    input logic                             rst_n,
    input ecc_inject_t                      ctrl,                     // register value as written
    input logic        [      NumBanks-1:0] inject_ready,
    input logic        [    ArrayAddrW-1:0] inject_addr [ NumBanks],
    input logic        [      NumBanks-1:0] inject_grant,
    input logic        [StoredLineBits-1:0] inject_flip,
    input logic        [      NumBanks-1:0] ecc_injected,
    input logic        [      NumBanks-1:0] ecc_error,
    input line_addr_t                       ecc_line    [ NumBanks],
    input logic        [     NumErrSrc-1:0] err_valid,
    input err_event_t                       err         [NumErrSrc]
);

  // ARMING
  // An arming starts on the rising edge of ARM and ends with its grant. The banks see the register
  // a cycle late, so a write is due the injection only while ARM was high in the previous cycle.
  logic                       pending;
  logic                       due;
  ecc_inject_t                ctrl_seen;
  logic        [NumBanks-1:0] expected;
  logic        [NumBanks-1:0] expected_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_seen <= '0;
      pending   <= 1'b0;
    end else begin
      ctrl_seen <= ctrl;
      if (inject_grant != '0 || !ctrl.arm) begin
        pending <= 1'b0;
      end else if (!ctrl_seen.arm) begin
        pending <= 1'b1;
      end
    end
  end

  assign due = pending && ctrl_seen.arm;

  always_comb begin
    expected = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      expected[bank] = inject_ready[bank] && (!ctrl_seen.match_location ||
          ((ctrl_seen.bank == bank_t'(bank)) && (inject_addr[bank] == {ctrl_seen.set, ctrl_seen.way})));
    end
    expected_first = '0;
    for (int bank = NumBanks - 1; bank >= 0; bank--) begin
      if (expected[bank]) expected_first = NumBanks'(1) << bank;
    end
  end

  a_inject_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(inject_grant));

  a_inject_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) (inject_grant != '0) |-> due);

  a_inject_first_match :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> (inject_grant == expected_first));

  a_injected_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_injected == $past(inject_grant));

  // FLIP MASK
  // The mask used by the write must hold the bits that were written with the arming.
  logic [StoredBitW:0] expected_ones;

  always_ff @(posedge clk) begin
    expected_ones <= (StoredBitW + 1)'(int'(ctrl_seen.bit_a) < StoredLineBits) +
        (StoredBitW + 1)'(ctrl_seen.two_bits && (int'(ctrl_seen.bit_b) < StoredLineBits) && (ctrl_seen.bit_b != ctrl_seen.bit_a));
  end

  a_flip_count :
  assert property (@(posedge clk) disable iff (!rst_n) (ecc_injected != '0) |-> ($countones(
      inject_flip
  ) == int'(expected_ones)));

  a_flip_bit_a :
  assert property (@(posedge clk) disable iff (!rst_n) ((ecc_injected != '0) && (int'($past(
      ctrl_seen.bit_a
  )) < StoredLineBits)) |-> inject_flip[$past(
      ctrl_seen.bit_a
  )]);

  a_flip_bit_b :
  assert property (@(posedge clk) disable iff (!rst_n) ((ecc_injected != '0) && $past(
      ctrl_seen.two_bits
  ) && (int'($past(
      ctrl_seen.bit_b
  )) < StoredLineBits)) |-> inject_flip[$past(
      ctrl_seen.bit_b
  )]);

  // ERROR LANES
  // Every uncorrectable read shows on its bank's lane the next cycle, so none can be dropped.
  line_addr_t error_line[NumBanks];

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (ecc_error[bank]) error_line[bank] <= ecc_line[bank];
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lane
    a_ecc_error_logged :
    assert property (@(posedge clk) disable iff (!rst_n) ecc_error[bank] |=> err_valid[ErrSrcData+bank] &&
        (err[ErrSrcData+bank].err_class == ERR_ECC_UNCORRECTABLE) && (err[ErrSrcData+bank].line == error_line[bank]));

    a_ecc_lane_source :
    assert property (@(posedge clk) disable iff (!rst_n) err_valid[ErrSrcData+bank] |-> $past(ecc_error[bank]));
  end

endmodule

bind iny_data iny_data_inject_chk #(
    .ArrayAddrW(ArrayAddrW)
) u_data_inject_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctrl        (csr.ctrl.ecc_inject),
    .inject_ready(bank_inject_ready),
    .inject_addr (bank_inject_addr),
    .inject_grant(inject_grant),
    .inject_flip (inject_flip),
    .ecc_injected(ecc_injected),
    .ecc_error   (bank_ecc_error),
    .ecc_line    (bank_ecc_line),
    .err_valid   (events.err_valid),
    .err         (events.err)
);
