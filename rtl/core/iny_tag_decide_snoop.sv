// S3 answer of one snoop: its response, where the data comes from, and the state it leaves the line in.
module iny_tag_decide_snoop
  import iny_pkg::*;
(
    input h2d_req_op_e opcode,
    input logic        link_active,

    // lookup and same-line trackers
    input logic        hit,
    input line_state_e hit_state,
    input logic        clf_match,
    input logic        rt_conflict,
    input logic        rt_go_received,
    input logic        wt_conflict,
    input logic        wt_is_evict,
    input logic        wt_is_dirty,
    input logic        wt_req_issued,
    input logic        wt_pull_committed,
    input logic        wt_data_left,

    output logic        answer,         // result goes to the snoop unit
    output logic        park,           // waits for the install of its line
    output d2h_rsp_op_e rsp,
    output snoop_src_e  source,
    output logic        array_data,     // data op reads the hit way
    output logic        wt_snoop,
    output logic        wt_cancel,
    output logic        wt_take_data,
    output logic        way_write,      // of the hit way
    output line_state_e way_state
);

  always_comb begin
    answer = 1'b1;
    park = 1'b0;
    rsp = RSP_I_HIT_I;
    source = SNP_SRC_NONE;
    array_data = 1'b0;
    wt_snoop = 1'b0;
    wt_cancel = 1'b0;
    wt_take_data = 1'b0;
    way_write = 1'b0;
    way_state = hit_state;

    // Snoops still in the bank at link-down are dropped without an answer or a state change.
    if (!link_active) begin
      answer = 1'b0;

    end else if (wt_conflict) begin
      wt_snoop = 1'b1;
      if (wt_is_evict && !wt_req_issued) begin
        wt_cancel = 1'b1;
        wt_take_data = wt_is_dirty;
        rsp = wt_is_dirty ? RSP_I_FWD_M : RSP_I_HIT_SE;
      end else if (wt_is_dirty && !wt_pull_committed && !wt_data_left) begin
        wt_take_data = 1'b1;
        rsp = RSP_I_FWD_M;
      end else if (wt_is_evict && !wt_is_dirty && !wt_pull_committed) begin
        rsp = RSP_I_HIT_SE;
      end
      if (wt_take_data) source = SNP_SRC_WRITE_TRACKER;

    end else if (rt_conflict && rt_go_received) begin
      // GO seen but the install is still to come: answer after it.
      answer = 1'b0;
      park = 1'b1;

    end else if (hit && !clf_match) begin
      unique case (hit_state)
        LINE_M: begin
          source = SNP_SRC_ARRAY;
          array_data = 1'b1;
          way_write = 1'b1;
          if (opcode == SNP_DATA) begin
            rsp = RSP_S_FWD_M;
            way_state = LINE_S;
          end else begin
            rsp = RSP_I_FWD_M;
            way_state = LINE_I;
          end
        end
        default: begin
          unique case (opcode)
            SNP_INV: begin
              rsp = RSP_I_HIT_SE;
              way_write = 1'b1;
              way_state = LINE_I;
            end
            SNP_DATA: begin
              rsp = RSP_S_HIT_SE;
              way_write = (hit_state == LINE_E);
              way_state = LINE_S;
            end
            default: rsp = RSP_V_HIT_V;
          endcase
        end
      endcase
    end
  end

endmodule
