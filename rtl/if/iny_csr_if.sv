// Control registers and link status broadcast from maintenance.
interface iny_csr_if;
  import iny_pkg::*;

  csr_ctrl_t ctrl;
  logic ports_open;  // recovery sweep finished
  logic link_active;  // coherent traffic allowed
  logic link_down;  // first cycle of recovery after a link-down
  logic flush_hold;  // whole-cache flush holds allocation and new line operations

  modport maint(output ctrl, output ports_open, output link_active, output link_down, output flush_hold);
  modport unit(input ctrl, input ports_open, input link_active, input link_down, input flush_hold);
endinterface
