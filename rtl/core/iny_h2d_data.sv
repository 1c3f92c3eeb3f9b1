// H2D Data: credits, legality check, delivery to the read trackers and the write CQID lines.
module iny_h2d_data
  import iny_pkg::*;
  import iny_h2d_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_active,

    iny_h2d_rt_if.h2d    h2d_rt,
    iny_h2d_wt_if.h2d    h2d_wt,
    iny_h2d_maint_if.h2d h2d_maint,
    iny_h2d_drop_if.data drop,

    input  logic       h2d_data_valid,
    input  cqid_t      h2d_data_cqid,
    input  line_data_t h2d_data_data,
    input  logic       h2d_data_poison,
    output logic       h2d_data_ready,
    output logic       h2d_data_credit_return
);

  localparam int unsigned DataCreditW = $clog2(H2dDataDepth + 1);

  logic link_active_q;
  logic link_rise;

  assign h2d_data_ready = link_active;
  assign link_rise      = link_active && !link_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_active_q <= 1'b0;
    end else begin
      link_active_q <= link_active;
    end
  end

  // CHECK STAGE
  logic       data_accept;
  logic       check_valid;
  cqid_t      check_cqid;
  line_data_t check_data;
  logic       check_poison;
  logic       check_legal;
  rd_flat_t   check_flat;
  dest_e      check_dest;
  clf_trk_t   check_clf_idx;
  logic       check_rd_named;
  logic       check_wr_named;  // a bound write CQID, whose tracker takes no H2D Data
  line_addr_t check_wr_line;
  line_addr_t check_bind_line;
  line_addr_t check_rf_line;
  logic       check_bypass;
  line_addr_t check_clf_line;

  assign data_accept = h2d_data_valid && h2d_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= data_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      check_cqid   <= h2d_data_cqid;
      check_data   <= h2d_data_data;
      check_poison <= h2d_data_poison;
    end
  end

  // WRITE CQID LINES
  // Read when H2D Data is accepted, so an illegal Data for a bound write CQID logs the line of its
  // tracker. A binding in the accept cycle is taken from the bind port, because the register file
  // returns an undefined word for a read of the row it writes.
  iny_rf_1r1w #(
      .Depth(NumWrCqid),
      .Width(LineAddrW)
  ) u_wr_line (
      .clk    (clk),
      .rd_en  (data_accept),
      .rd_addr(h2d_data_cqid[WrCqidW-1:0]),
      .rd_data(check_rf_line),
      .wr_en  (h2d_wt.bind_valid),
      .wr_addr(h2d_wt.bind_cqid),
      .wr_data(h2d_wt.bind_line),
      .wr_mask({LineAddrW{1'b1}})
  );

  always_ff @(posedge clk) begin
    if (data_accept) begin
      check_bypass    <= h2d_wt.bind_valid && (h2d_wt.bind_cqid == h2d_data_cqid[WrCqidW-1:0]);
      check_bind_line <= h2d_wt.bind_line;
    end
  end

  assign check_dest = dest_of(check_cqid);
  assign check_flat = rd_flat_of(check_cqid[6+:BankW], check_cqid[RdTrkW-1:0]);
  assign check_clf_idx = check_cqid[ClfTrkW-1:0];
  assign check_wr_line = check_bypass ? check_bind_line : check_rf_line;
  assign check_wr_named = (check_dest == DEST_WR) && drop.wr_bound[check_cqid[WrCqidW-1:0]];
  assign check_rd_named = (check_dest == DEST_RD) && h2d_rt.busy[check_flat];
  assign check_clf_line = ((check_dest == DEST_CLF) && h2d_maint.clf_allocated[check_clf_idx]) ?
      h2d_maint.clf_line[check_clf_idx] : '0;

  // APPLY STAGE
  logic       apply_valid;
  logic       apply_legal;
  logic       apply_rd_named;
  cqid_t      apply_cqid;
  line_data_t apply_data;
  logic       apply_poison;
  line_addr_t apply_line;
  rd_gen_t    apply_gen;
  logic       data_drop;
  logic       data_forward;

  assign check_legal = check_rd_named && !h2d_rt.expect_no_data[check_flat] && !h2d_rt.data_received[check_flat] &&
      !(apply_valid && apply_legal && (apply_cqid == check_cqid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_valid    <= 1'b0;
      apply_legal    <= 1'b0;
      apply_rd_named <= 1'b0;
    end else begin
      apply_valid    <= check_valid;
      apply_legal    <= check_valid && check_legal;
      apply_rd_named <= check_valid && check_rd_named;
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid) begin
      apply_cqid   <= check_cqid;
      apply_data   <= check_data;
      apply_poison <= check_poison;
      apply_line   <= check_wr_named ? check_wr_line : check_clf_line;
      apply_gen    <= drop.rd_gen[check_flat];
    end
  end

  assign data_forward       = apply_valid && apply_legal && link_active;
  assign data_drop          = apply_valid && !apply_legal && link_active;
  assign h2d_rt.data_valid  = data_forward;
  assign h2d_rt.data_bank   = apply_cqid[6+:BankW];
  assign h2d_rt.data_idx    = apply_cqid[RdTrkW-1:0];
  assign h2d_rt.data        = apply_data;
  assign h2d_rt.data_poison = apply_poison;

  assign drop.data_valid    = data_drop;
  assign drop.data_cqid     = apply_cqid;
  assign drop.data_line     = apply_line;
  assign drop.data_rd_named = apply_rd_named;
  assign drop.data_gen      = apply_gen;

  // CREDITS
  // As on the Rsp lanes, the two stages are the buffer and a credit returns the cycle after its
  // message leaves the apply stage.
  logic [DataCreditW-1:0] credit_pending;
  logic [DataCreditW-1:0] credit_free;
  logic                   credit_send;

  assign credit_free = credit_pending + DataCreditW'(apply_valid);
  assign credit_send = (credit_free != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_pending         <= '0;
      h2d_data_credit_return <= 1'b0;
    end else if (!link_active) begin
      credit_pending         <= '0;
      h2d_data_credit_return <= 1'b0;
    end else if (link_rise) begin
      credit_pending         <= DataCreditW'(H2dDataDepth) - DataCreditW'(check_valid);
      h2d_data_credit_return <= 1'b0;
    end else begin
      credit_pending         <= credit_free - DataCreditW'(credit_send);
      h2d_data_credit_return <= credit_send;
    end
  end

endmodule
