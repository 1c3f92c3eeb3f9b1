// Assertions for the register block and the recovery sequence.
module iny_maint_chk
  import iny_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic                     ports_open,
    input logic                     link_active,
    input logic [     NumBanks-1:0] bank_swept,
    input logic [NumErrClasses-1:0] irq_status,
    input logic [NumErrClasses-1:0] irq_enable,
    input logic                     irq
);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready == (apb_psel && apb_penable));

  a_no_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_pslverr);

  a_active_after_open :
  assert property (@(posedge clk) disable iff (!rst_n) link_active |-> ports_open);

  a_open_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ports_open) |-> &bank_swept);

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(|(irq_status & irq_enable)));

endmodule

bind iny_maint iny_maint_chk u_maint_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .ports_open(csr.ports_open),
    .link_active(csr.link_active),
    .bank_swept(bank_swept),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq)
);
