// Credit-aware schedulers and output stages of the D2H Req, Rsp and Data channels.
module iny_d2h_arb
  import iny_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
          iny_d2h_if.arb  d2h,
          iny_csr_if.unit csr,

    // D2H Req, two lanes
    output logic              d2h_req0_valid,
    output d2h_req_op_e       d2h_req0_opcode,
    output cqid_t             d2h_req0_cqid,
    output line_addr_t        d2h_req0_addr,
    output logic              d2h_req1_valid,
    output d2h_req_op_e       d2h_req1_opcode,
    output cqid_t             d2h_req1_cqid,
    output line_addr_t        d2h_req1_addr,
    input  logic              d2h_req_ready,
    input  logic        [1:0] d2h_req_credit_return,

    // D2H Rsp
    output logic        d2h_rsp_valid,
    output d2h_rsp_op_e d2h_rsp_opcode,
    output uqid_t       d2h_rsp_uqid,
    input  logic        d2h_rsp_ready,
    input  logic        d2h_rsp_credit_return,

    // D2H Data
    output logic       d2h_data_valid,
    output uqid_t      d2h_data_uqid,
    output line_data_t d2h_data_data,
    output line_strb_t d2h_data_byte_en,
    output logic       d2h_data_bogus,
    output logic       d2h_data_poison,
    input  logic       d2h_data_ready,
    input  logic       d2h_data_credit_return
);

  localparam int unsigned CreditW = 8;  // deepest link receive buffer is 255 messages
  localparam int unsigned BoundW = 8;  // SNOOP_DATA_BOUND field

  logic link_active;

  assign link_active = csr.link_active;

  // RECOVERY START
  // The credit counters clear in the first cycle the link is inactive and still count that
  // cycle's returns, because the link layer may return credits from then on.
  logic link_active_q;
  logic link_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) link_active_q <= 1'b0;
    else link_active_q <= link_active;
  end

  assign link_drop = link_active_q && !link_active;

  // REQ ROUND ROBIN
  // Two grants per cycle in round-robin order from one priority mask. The mask moves past the
  // last grant taken.
  logic [NumReqSrc-1:0] req_request;
  logic [NumReqSrc-1:0] req_mask;
  logic [NumReqSrc-1:0] req_first;
  logic [NumReqSrc-1:0] req_first_above;
  logic                 req_any;
  logic [NumReqSrc-1:0] req_rest;
  logic [NumReqSrc-1:0] req_second;
  logic [NumReqSrc-1:0] req_second_above;
  logic                 req_rest_any;
  logic [NumReqSrc-1:0] req_last_above;

  assign req_request = d2h.req_valid;

  iny_rr_pick #(
      .Width(NumReqSrc)
  ) u_req_first (
      .request(req_request),
      .mask   (req_mask),
      .grant  (req_first),
      .above  (req_first_above),
      .any    (req_any)
  );

  assign req_rest = req_request & ~req_first;

  iny_rr_pick #(
      .Width(NumReqSrc)
  ) u_req_second (
      .request(req_rest),
      .mask   (req_mask),
      .grant  (req_second),
      .above  (req_second_above),
      .any    (req_rest_any)
  );

  // REQ OUTPUT STAGE
  logic     [  CreditW-1:0] req_credits;
  logic                     req_stage_free;
  logic                     req_take0;
  logic                     req_take1;
  logic     [NumReqSrc-1:0] req_taken;
  logic                     req0_valid;
  logic                     req1_valid;
  d2h_req_t                 req0;
  d2h_req_t                 req1;
  d2h_req_t                 req_first_msg;
  d2h_req_t                 req_second_msg;

  // A stage that drains this cycle loads again at once, which puts d2h_req_ready on the take path.
  assign req_stage_free = !req0_valid || d2h_req_ready;
  assign req_take0 = link_active && req_stage_free && req_any && (req_credits != '0);
  assign req_take1 = req_take0 && req_rest_any && (req_credits > CreditW'(1));
  assign req_last_above = req_take1 ? req_second_above : req_first_above;
  assign req_taken = (req_take0 ? req_first : '0) | (req_take1 ? req_second : '0);
  assign d2h.req_ready = req_taken;

  always_comb begin
    req_first_msg  = '0;
    req_second_msg = '0;
    for (int source = 0; source < NumReqSrc; source++) begin
      if (req_first[source]) req_first_msg = d2h.req[source];
      if (req_second[source]) req_second_msg = d2h.req[source];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_mask <= '1;
    end else if (req_take0) begin
      req_mask <= req_last_above;
    end
  end

  // A link that is not active empties the stage.
  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      req0_valid <= 1'b0;
      req1_valid <= 1'b0;
    end else if (req_stage_free) begin
      req0_valid <= req_take0;
      req1_valid <= req_take1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_credits <= '0;
    end else if (link_drop) begin
      req_credits <= CreditW'(d2h_req_credit_return);
    end else begin
      req_credits <= req_credits + CreditW'(d2h_req_credit_return) - CreditW'(req_take0) - CreditW'(req_take1);
    end
  end

  always_ff @(posedge clk) begin
    if (req_take0) req0 <= req_first_msg;
    if (req_take1) req1 <= req_second_msg;
  end

  // Recovery drops a staged message in its first cycle, so the valids are masked by the link state.
  assign d2h_req0_valid  = req0_valid && link_active;
  assign d2h_req0_opcode = req0.opcode;
  assign d2h_req0_cqid   = req0.cqid;
  assign d2h_req0_addr   = req0.line;
  assign d2h_req1_valid  = req1_valid && link_active;
  assign d2h_req1_opcode = req1.opcode;
  assign d2h_req1_cqid   = req1.cqid;
  assign d2h_req1_addr   = req1.line;

  // RSP OUTPUT STAGE
  logic     [CreditW-1:0] rsp_credits;
  logic                   rsp_offered;
  logic                   rsp_take;
  logic                   rsp_valid;
  d2h_rsp_t               rsp;

  assign rsp_offered = d2h.rsp_valid;
  assign rsp_take = link_active && (!rsp_valid || d2h_rsp_ready) && rsp_offered && (rsp_credits != '0);
  assign d2h.rsp_ready = rsp_take;

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      rsp_valid <= 1'b0;
    end else if (!rsp_valid || d2h_rsp_ready) begin
      rsp_valid <= rsp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credits <= '0;
    end else if (link_drop) begin
      rsp_credits <= CreditW'(d2h_rsp_credit_return);
    end else begin
      rsp_credits <= rsp_credits + CreditW'(d2h_rsp_credit_return) - CreditW'(rsp_take);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) rsp <= d2h.rsp;
  end

  assign d2h_rsp_valid  = rsp_valid && link_active;
  assign d2h_rsp_opcode = rsp.opcode;
  assign d2h_rsp_uqid   = rsp.uqid;

  // DATA CHOICE
  // Snoop data goes first. After the bound of snoop grants in a row with pull data waiting, one
  // pull goes ahead. A bound of 0 acts as 1.
  logic                    snp_offered;
  logic                    pull_offered;
  logic      [ BoundW-1:0] snoop_bound;
  logic      [ BoundW-1:0] snoop_streak;
  logic                    pull_first;
  logic      [CreditW-1:0] data_credits;
  logic                    data_stage_free;
  logic                    data_can_take;
  logic                    snp_take;
  logic                    pull_take;
  logic                    data_valid;
  logic                    data_pull;  // the staged message came from wr_data
  d2h_data_t               data;

  assign snoop_bound = (csr.ctrl.snoop_data_bound == '0) ? BoundW'(1) : csr.ctrl.snoop_data_bound;
  assign snp_offered = d2h.snp_data_valid;
  assign pull_offered = d2h.wr_data_valid;
  assign pull_first = pull_offered && (!snp_offered || (snoop_streak >= snoop_bound));

  // DATA OUTPUT STAGE
  assign data_stage_free = !data_valid || d2h_data_ready;
  assign data_can_take = link_active && data_stage_free && (data_credits != '0);
  assign snp_take = data_can_take && snp_offered && !pull_first;
  assign pull_take = data_can_take && pull_first;
  assign d2h.snp_data_ready = snp_take;
  assign d2h.wr_data_ready = pull_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_credits <= '0;
    end else if (link_drop) begin
      data_credits <= CreditW'(d2h_data_credit_return);
    end else begin
      data_credits <= data_credits + CreditW'(d2h_data_credit_return) - CreditW'(snp_take || pull_take);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_active) begin
      data_valid   <= 1'b0;
      data_pull    <= 1'b0;
      snoop_streak <= '0;
    end else begin
      if (data_stage_free) begin
        data_valid <= snp_take || pull_take;
        data_pull  <= pull_take;
      end
      if (pull_take) begin
        snoop_streak <= '0;
      end else if (snp_take) begin
        snoop_streak <= pull_offered ? snoop_streak + 1'b1 : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (snp_take) begin
      data <= d2h.snp_data;
    end else if (pull_take) begin
      data <= d2h.wr_data;
    end
  end

  assign d2h_data_valid = data_valid && link_active;
  assign d2h.wr_data_sent = d2h_data_valid && d2h_data_ready && data_pull;
  assign d2h_data_uqid = data.uqid;
  assign d2h_data_data = data.data;
  assign d2h_data_byte_en = data.byte_en;
  assign d2h_data_bogus = data.bogus;
  assign d2h_data_poison = data.poison;

endmodule
