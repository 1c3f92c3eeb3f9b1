// Assertions on the read-tracker install lane as a tag bank receives it.
module iny_rt_install_chk
  import iny_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic       clk,
    input logic       rst_n,
    input logic       install_valid,
    input line_addr_t install_line,
    input logic       install_timeout,
    input logic       install_aborted,
    input logic       install_orphan
);

  a_install_line_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> bank_of(install_line) == bank_t'(Bank));

  // A timeout install answers the operation now, so it is neither an abort nor a late install.
  a_timeout_install_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install_timeout |-> !install_aborted && !install_orphan);

endmodule

bind iny_tag_bank iny_rt_install_chk #(
    .Bank(Bank)
) u_rt_install_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .install_valid  (rt_install_valid),
    .install_line   (rt_install.line),
    .install_timeout(rt_install.timeout),
    .install_aborted(rt_install.aborted),
    .install_orphan (rt_install.orphan)
);
