// Cover points of the test plan, seen at the link, AXI and error-log ports.
module iny_cover_chk
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_up,

    // link channels
    input logic                    d2h_req0_valid,
    input d2h_req_op_e             d2h_req0_opcode,
    input logic        [CqidW-1:0] d2h_req0_cqid,
    input line_addr_t              d2h_req0_addr,
    input logic                    d2h_req1_valid,
    input d2h_req_op_e             d2h_req1_opcode,
    input logic        [CqidW-1:0] d2h_req1_cqid,
    input line_addr_t              d2h_req1_addr,
    input logic                    d2h_req_ready,
    input logic                    d2h_rsp_valid,
    input d2h_rsp_op_e             d2h_rsp_opcode,
    input logic                    d2h_rsp_ready,
    input logic                    d2h_data_valid,
    input logic                    d2h_data_bogus,
    input logic                    d2h_data_poison,
    input logic                    d2h_data_ready,
    input logic                    h2d_req_valid,
    input line_addr_t              h2d_req_addr,
    input logic                    h2d_req_ready,
    input logic                    h2d_rsp0_valid,
    input h2d_rsp_op_e             h2d_rsp0_opcode,
    input logic        [CqidW-1:0] h2d_rsp0_cqid,
    input go_state_e               h2d_rsp0_go_state,
    input logic                    h2d_rsp1_valid,
    input h2d_rsp_op_e             h2d_rsp1_opcode,
    input logic        [CqidW-1:0] h2d_rsp1_cqid,
    input go_state_e               h2d_rsp1_go_state,
    input logic                    h2d_rsp_ready,
    input logic                    h2d_data_valid,
    input logic        [CqidW-1:0] h2d_data_cqid,
    input logic                    h2d_data_poison,
    input logic                    h2d_data_ready,

    // AXI responses, every port
    input logic [NumPorts-1:0] axi_rvalid,
    input logic [NumPorts-1:0] axi_rready,
    input logic [NumPorts-1:0] axi_rslverr,
    input logic [NumPorts-1:0] axi_bvalid,
    input logic [NumPorts-1:0] axi_bready,
    input logic [NumPorts-1:0] axi_bslverr,
    input logic                irq,

    // error classes raised in the error log this cycle
    input logic [NumErrClasses-1:0] err_logged,

    // full trackers and queues, per bank
    input logic [NumBanks-1:0] replay_full,
    input logic [NumBanks-1:0] rd_trk_full,
    input logic                wr_trk_full,
    input logic                snp_trk_full
);

  localparam int unsigned NumRdCqid = CqidWrBase;
  localparam int unsigned RdCqidW = $clog2(NumRdCqid);

  // LINK TRANSFERS
  logic [1:0] req_take;
  d2h_req_op_e req_opcode[2];
  logic [CqidW-1:0] req_cqid[2];
  line_addr_t req_addr[2];
  logic [1:0] rsp_take;
  h2d_rsp_op_e rsp_opcode[2];
  logic [CqidW-1:0] rsp_cqid[2];
  go_state_e rsp_go_state[2];
  logic snoop_take;
  logic data_take;

  assign req_take[0] = d2h_req0_valid && d2h_req_ready;
  assign req_take[1] = d2h_req1_valid && d2h_req_ready;
  assign req_opcode[0] = d2h_req0_opcode;
  assign req_opcode[1] = d2h_req1_opcode;
  assign req_cqid[0] = d2h_req0_cqid;
  assign req_cqid[1] = d2h_req1_cqid;
  assign req_addr[0] = d2h_req0_addr;
  assign req_addr[1] = d2h_req1_addr;
  assign rsp_take[0] = h2d_rsp0_valid && h2d_rsp_ready;
  assign rsp_take[1] = h2d_rsp1_valid && h2d_rsp_ready;
  assign rsp_opcode[0] = h2d_rsp0_opcode;
  assign rsp_opcode[1] = h2d_rsp1_opcode;
  assign rsp_cqid[0] = h2d_rsp0_cqid;
  assign rsp_cqid[1] = h2d_rsp1_cqid;
  assign rsp_go_state[0] = h2d_rsp0_go_state;
  assign rsp_go_state[1] = h2d_rsp1_go_state;
  assign snoop_take = h2d_req_valid && h2d_req_ready;
  assign data_take = h2d_data_valid && h2d_data_ready;

  function automatic logic is_read(d2h_req_op_e opcode);
    return opcode inside {D2H_RD_SHARED, D2H_RD_ANY, D2H_RD_OWN, D2H_RD_OWN_NO_DATA};
  endfunction

  function automatic logic is_evict(d2h_req_op_e opcode);
    return opcode inside {D2H_DIRTY_EVICT, D2H_CLEAN_EVICT, D2H_CLEAN_EVICT_NO_DATA};
  endfunction

  function automatic logic is_write_cqid(logic [CqidW-1:0] cqid);
    return cqid >= CqidW'(CqidWrBase) && cqid < CqidW'(CqidWrBase + NumWrTrk);
  endfunction

  // SHADOW OF OPEN REQUESTS
  // Kept per CQID from the messages alone. Link recovery aborts every tracker, so the shadow is cleared
  // while the link is down.
  line_addr_t                 read_line                 [NumRdCqid];
  logic       [NumRdCqid-1:0] read_go_wait;
  logic       [NumRdCqid-1:0] read_data_wait;
  line_addr_t                 write_line                [ NumWrTrk];
  logic       [ NumWrTrk-1:0] evict_open;
  logic       [ NumWrTrk-1:0] write_pull_seen;
  logic       [ NumWrTrk-1:0] fast_go_seen;
  logic       [ NumWrTrk-1:0] ext_cmp_seen;

  logic       [          1:0] go_before_data;
  logic       [          1:0] go_after_pull;
  logic       [          1:0] ext_cmp_after_fast_go;
  logic       [          1:0] fast_go_after_ext_cmp;
  logic       [          1:0] go_err_pull_after_ext_cmp;
  logic                       data_before_go;

  // ORDER WITHIN ONE CYCLE
  // Each message is judged on its CQID as the messages ahead of it left it: lane 1 after lane 0, and H2D Data
  // after both lanes. The shadow registers only hold the state of earlier cycles.
  logic       [          1:0] read_go;
  logic                       lane_pair;
  logic       [          1:0] go_wait_met;
  logic       [          1:0] pull_met;
  logic       [          1:0] fast_go_met;
  logic       [          1:0] ext_cmp_met;
  logic                       data_go_wait_met;

  assign lane_pair = rsp_take[0] && rsp_take[1] && (rsp_cqid[0] == rsp_cqid[1]);

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      read_go[lane] = rsp_take[lane] && rsp_cqid[lane] < CqidW'(NumRdCqid) && rsp_opcode[lane] == H2D_GO;
      go_wait_met[lane] = read_go_wait[RdCqidW'(rsp_cqid[lane])];
      pull_met[lane] = write_pull_seen[WrTrkW'(rsp_cqid[lane])];
      fast_go_met[lane] = fast_go_seen[WrTrkW'(rsp_cqid[lane])];
      ext_cmp_met[lane] = ext_cmp_seen[WrTrkW'(rsp_cqid[lane])];
    end
    if (lane_pair) begin
      if (read_go[0]) go_wait_met[1] = 1'b0;
      if (rsp_opcode[0] == H2D_WRITE_PULL) pull_met[1] = 1'b1;
      if (rsp_opcode[0] == H2D_FAST_GO_WRITE_PULL) fast_go_met[1] = 1'b1;
      if (rsp_opcode[0] == H2D_EXT_CMP) ext_cmp_met[1] = 1'b1;
    end
    data_go_wait_met = read_go_wait[RdCqidW'(h2d_data_cqid)];
    for (int lane = 0; lane < 2; lane++) begin
      if (read_go[lane] && (rsp_cqid[lane] == h2d_data_cqid)) data_go_wait_met = 1'b0;
    end
  end

  always_comb begin
    go_before_data = '0;
    go_after_pull = '0;
    ext_cmp_after_fast_go = '0;
    fast_go_after_ext_cmp = '0;
    go_err_pull_after_ext_cmp = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (read_go[lane]) begin
        go_before_data[lane] = go_wait_met[lane] && read_data_wait[RdCqidW'(rsp_cqid[lane])];
      end
      if (rsp_take[lane] && is_write_cqid(rsp_cqid[lane])) begin
        go_after_pull[lane] = rsp_opcode[lane] == H2D_GO && pull_met[lane];
        ext_cmp_after_fast_go[lane] = rsp_opcode[lane] == H2D_EXT_CMP && fast_go_met[lane];
        fast_go_after_ext_cmp[lane] = rsp_opcode[lane] == H2D_FAST_GO_WRITE_PULL && ext_cmp_met[lane];
        go_err_pull_after_ext_cmp[lane] = rsp_opcode[lane] == H2D_GO_ERR_WRITE_PULL && ext_cmp_met[lane];
      end
    end
    data_before_go = data_take && h2d_data_cqid < CqidW'(NumRdCqid)
        && data_go_wait_met && read_data_wait[RdCqidW'(h2d_data_cqid)];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      read_go_wait    <= '0;
      read_data_wait  <= '0;
      evict_open      <= '0;
      write_pull_seen <= '0;
      fast_go_seen    <= '0;
      ext_cmp_seen    <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (req_take[lane] && is_read(req_opcode[lane]) && req_cqid[lane] < CqidW'(NumRdCqid)) begin
          read_line[RdCqidW'(req_cqid[lane])]      <= req_addr[lane];
          read_go_wait[RdCqidW'(req_cqid[lane])]   <= 1'b1;
          read_data_wait[RdCqidW'(req_cqid[lane])] <= req_opcode[lane] != D2H_RD_OWN_NO_DATA;
        end
        if (req_take[lane] && is_write_cqid(req_cqid[lane])) begin
          write_line[WrTrkW'(req_cqid[lane])]      <= req_addr[lane];
          evict_open[WrTrkW'(req_cqid[lane])]      <= is_evict(req_opcode[lane]);
          write_pull_seen[WrTrkW'(req_cqid[lane])] <= 1'b0;
          fast_go_seen[WrTrkW'(req_cqid[lane])]    <= 1'b0;
          ext_cmp_seen[WrTrkW'(req_cqid[lane])]    <= 1'b0;
        end
        if (rsp_take[lane] && rsp_cqid[lane] < CqidW'(NumRdCqid) && rsp_opcode[lane] == H2D_GO) begin
          read_go_wait[RdCqidW'(rsp_cqid[lane])] <= 1'b0;
        end
        if (rsp_take[lane] && is_write_cqid(rsp_cqid[lane])) begin
          evict_open[WrTrkW'(rsp_cqid[lane])] <= 1'b0;
          if (rsp_opcode[lane] == H2D_WRITE_PULL) write_pull_seen[WrTrkW'(rsp_cqid[lane])] <= 1'b1;
          if (rsp_opcode[lane] == H2D_FAST_GO_WRITE_PULL)
            fast_go_seen[WrTrkW'(rsp_cqid[lane])] <= 1'b1;
          if (rsp_opcode[lane] == H2D_EXT_CMP) ext_cmp_seen[WrTrkW'(rsp_cqid[lane])] <= 1'b1;
        end
      end
      if (data_take && h2d_data_cqid < CqidW'(NumRdCqid))
        read_data_wait[RdCqidW'(h2d_data_cqid)] <= 1'b0;
    end
  end

  // SNOOPS MEETING OPEN REQUESTS
  logic snoop_meets_read;
  logic snoop_meets_evict;
  logic read_in_flight;

  always_comb begin
    snoop_meets_read  = 1'b0;
    snoop_meets_evict = 1'b0;
    for (int c = 0; c < NumRdCqid; c++) begin
      if ((read_go_wait[c] || read_data_wait[c]) && read_line[c] == h2d_req_addr)
        snoop_meets_read = 1'b1;
    end
    for (int c = 0; c < NumWrTrk; c++) begin
      if (evict_open[c] && write_line[c] == h2d_req_addr) snoop_meets_evict = 1'b1;
    end
    snoop_meets_read  = snoop_meets_read && snoop_take;
    snoop_meets_evict = snoop_meets_evict && snoop_take;
  end

  assign read_in_flight = (read_go_wait | read_data_wait) != '0;

  // GO STATES ON READS
  go_state_e read_state[2];

  assign read_state = rsp_go_state;

  cp_read_go_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    (read_go[0] && read_state[0] == GO_I) || (read_go[1] && read_state[1] == GO_I));
  cp_read_go_s :
  cover property (@(posedge clk) disable iff (!rst_n)
    (read_go[0] && read_state[0] == GO_S) || (read_go[1] && read_state[1] == GO_S));
  cp_read_go_e :
  cover property (@(posedge clk) disable iff (!rst_n)
    (read_go[0] && read_state[0] == GO_E) || (read_go[1] && read_state[1] == GO_E));
  cp_read_go_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    (read_go[0] && read_state[0] == GO_M) || (read_go[1] && read_state[1] == GO_M));
  cp_read_go_err :
  cover property (@(posedge clk) disable iff (!rst_n)
    (read_go[0] && read_state[0] == GO_ERR) || (read_go[1] && read_state[1] == GO_ERR));

  // ANSWER ORDERS
  cp_read_data_before_go :
  cover property (@(posedge clk) disable iff (!rst_n) data_before_go);
  cp_read_go_before_data :
  cover property (@(posedge clk) disable iff (!rst_n) go_before_data != '0);
  cp_write_go_write_pull :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rsp_take[0] && rsp_opcode[0] == H2D_GO_WRITE_PULL) || (rsp_take[1] && rsp_opcode[1] == H2D_GO_WRITE_PULL));
  cp_write_go_write_pull_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rsp_take[0] && rsp_opcode[0] == H2D_GO_WRITE_PULL_DROP)
    || (rsp_take[1] && rsp_opcode[1] == H2D_GO_WRITE_PULL_DROP));
  cp_write_go_err_write_pull :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rsp_take[0] && rsp_opcode[0] == H2D_GO_ERR_WRITE_PULL)
    || (rsp_take[1] && rsp_opcode[1] == H2D_GO_ERR_WRITE_PULL));
  cp_write_pull_then_go :
  cover property (@(posedge clk) disable iff (!rst_n) go_after_pull != '0);
  cp_weak_fast_go_then_ext_cmp :
  cover property (@(posedge clk) disable iff (!rst_n) ext_cmp_after_fast_go != '0);
  cp_weak_ext_cmp_then_fast_go :
  cover property (@(posedge clk) disable iff (!rst_n) fast_go_after_ext_cmp != '0);
  cp_weak_ext_cmp_then_go_err_write_pull :
  cover property (@(posedge clk) disable iff (!rst_n) go_err_pull_after_ext_cmp != '0);

  // TWO-LANE CHANNELS
  cp_d2h_req_two_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) req_take == 2'b11);
  cp_h2d_rsp_two_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take == 2'b11);
  cp_h2d_rsp_one_tracker_two_lanes :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_take == 2'b11 && rsp_cqid[0] == rsp_cqid[1]);

  // D2H REQUESTS
  cp_d2h_rd_shared :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_RD_SHARED) || (req_take[1] && req_opcode[1] == D2H_RD_SHARED));
  cp_d2h_rd_any :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_RD_ANY) || (req_take[1] && req_opcode[1] == D2H_RD_ANY));
  cp_d2h_rd_own :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_RD_OWN) || (req_take[1] && req_opcode[1] == D2H_RD_OWN));
  cp_d2h_rd_own_no_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_RD_OWN_NO_DATA) || (req_take[1] && req_opcode[1] == D2H_RD_OWN_NO_DATA));
  cp_d2h_dirty_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_DIRTY_EVICT) || (req_take[1] && req_opcode[1] == D2H_DIRTY_EVICT));
  cp_d2h_clean_evict :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_CLEAN_EVICT) || (req_take[1] && req_opcode[1] == D2H_CLEAN_EVICT));
  cp_d2h_clean_evict_no_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_CLEAN_EVICT_NO_DATA)
    || (req_take[1] && req_opcode[1] == D2H_CLEAN_EVICT_NO_DATA));
  cp_d2h_wr_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_WR_INV) || (req_take[1] && req_opcode[1] == D2H_WR_INV));
  cp_d2h_itom_wr :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_ITOM_WR) || (req_take[1] && req_opcode[1] == D2H_ITOM_WR));
  cp_d2h_wo_wr_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_WO_WR_INV) || (req_take[1] && req_opcode[1] == D2H_WO_WR_INV));
  cp_d2h_wo_wr_inv_f :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_WO_WR_INV_F) || (req_take[1] && req_opcode[1] == D2H_WO_WR_INV_F));
  cp_d2h_cl_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_CL_FLUSH) || (req_take[1] && req_opcode[1] == D2H_CL_FLUSH));
  cp_d2h_cache_flushed :
  cover property (@(posedge clk) disable iff (!rst_n)
    (req_take[0] && req_opcode[0] == D2H_CACHE_FLUSHED) || (req_take[1] && req_opcode[1] == D2H_CACHE_FLUSHED));

  // SNOOP ANSWERS
  cp_snoop_rsp_i_hit_i :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_I_HIT_I);
  cp_snoop_rsp_v_hit_v :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_V_HIT_V);
  cp_snoop_rsp_i_hit_se :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_I_HIT_SE);
  cp_snoop_rsp_s_hit_se :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_S_HIT_SE);
  cp_snoop_rsp_s_fwd_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_S_FWD_M);
  cp_snoop_rsp_i_fwd_m :
  cover property (@(posedge clk) disable iff (!rst_n)
    d2h_rsp_valid && d2h_rsp_ready && d2h_rsp_opcode == RSP_I_FWD_M);

  // RACES
  cp_snoop_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_meets_read);
  cp_snoop_meets_evict :
  cover property (@(posedge clk) disable iff (!rst_n) snoop_meets_evict);
  cp_bogus_data :
  cover property (@(posedge clk) disable iff (!rst_n) d2h_data_valid && d2h_data_ready && d2h_data_bogus);

  // FULL TRACKERS AND HELD CHANNELS
  cp_replay_full :
  cover property (@(posedge clk) disable iff (!rst_n) replay_full != '0);
  cp_read_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_trk_full != '0);
  cp_write_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) wr_trk_full);
  cp_snoop_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) snp_trk_full);
  cp_d2h_req_held :
  cover property (@(posedge clk) disable iff (!rst_n) d2h_req0_valid && !d2h_req_ready);
  cp_d2h_data_held :
  cover property (@(posedge clk) disable iff (!rst_n) d2h_data_valid && !d2h_data_ready);

  // ERRORS
  cp_err_ecc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_ECC_CORRECTED]);
  cp_err_ecc_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_ECC_UNCORRECTABLE]);
  cp_err_poison_received :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_POISON_RECEIVED]);
  cp_err_go_err :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_GO_ERR]);
  cp_err_go_err_write_pull :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_GO_ERR_WRITE_PULL]);
  cp_err_illegal_drop :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_ILLEGAL_DROP]);
  cp_err_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_PROTOCOL]);
  cp_err_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_TIMEOUT]);
  cp_err_dirty_lost :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_DIRTY_LOST]);
  cp_err_flush :
  cover property (@(posedge clk) disable iff (!rst_n) err_logged[ERR_FLUSH]);
  cp_poison_in :
  cover property (@(posedge clk) disable iff (!rst_n) data_take && h2d_data_poison);
  cp_poison_out :
  cover property (@(posedge clk) disable iff (!rst_n) d2h_data_valid && d2h_data_ready && d2h_data_poison);
  cp_axi_read_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) (axi_rvalid & axi_rready & axi_rslverr) != '0);
  cp_axi_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) (axi_bvalid & axi_bready & axi_bslverr) != '0);
  cp_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // RECOVERY
  // The reset cover samples the shadow as it stood before the reset cleared it. It requires the link up
  // because the shadow is random until the first reset, which the harness starts with the link down.
  cp_reset_in_flight :
  cover property (@(posedge clk) !rst_n && link_up && read_in_flight);
  cp_link_down_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) !link_up && read_in_flight);

endmodule

bind iny_dcoh iny_cover_chk u_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .d2h_req0_valid(d2h_req0_valid),
    .d2h_req0_opcode(d2h_req0_opcode),
    .d2h_req0_cqid(d2h_req0_cqid),
    .d2h_req0_addr(d2h_req0_addr),
    .d2h_req1_valid(d2h_req1_valid),
    .d2h_req1_opcode(d2h_req1_opcode),
    .d2h_req1_cqid(d2h_req1_cqid),
    .d2h_req1_addr(d2h_req1_addr),
    .d2h_req_ready(d2h_req_ready),
    .d2h_rsp_valid(d2h_rsp_valid),
    .d2h_rsp_opcode(d2h_rsp_opcode),
    .d2h_rsp_ready(d2h_rsp_ready),
    .d2h_data_valid(d2h_data_valid),
    .d2h_data_bogus(d2h_data_bogus),
    .d2h_data_poison(d2h_data_poison),
    .d2h_data_ready(d2h_data_ready),
    .h2d_req_valid(h2d_req_valid),
    .h2d_req_addr(h2d_req_addr),
    .h2d_req_ready(h2d_req_ready),
    .h2d_rsp0_valid(h2d_rsp0_valid),
    .h2d_rsp0_opcode(h2d_rsp0_opcode),
    .h2d_rsp0_cqid(h2d_rsp0_cqid),
    .h2d_rsp0_go_state(h2d_rsp0_go_state),
    .h2d_rsp1_valid(h2d_rsp1_valid),
    .h2d_rsp1_opcode(h2d_rsp1_opcode),
    .h2d_rsp1_cqid(h2d_rsp1_cqid),
    .h2d_rsp1_go_state(h2d_rsp1_go_state),
    .h2d_rsp_ready(h2d_rsp_ready),
    .h2d_data_valid(h2d_data_valid),
    .h2d_data_cqid(h2d_data_cqid),
    .h2d_data_poison(h2d_data_poison),
    .h2d_data_ready(h2d_data_ready),
    .axi_rvalid({s3_axi_rvalid, s2_axi_rvalid, s1_axi_rvalid, s0_axi_rvalid}),
    .axi_rready({s3_axi_rready, s2_axi_rready, s1_axi_rready, s0_axi_rready}),
    .axi_rslverr({
      s3_axi_rresp == AXI_SLVERR,
      s2_axi_rresp == AXI_SLVERR,
      s1_axi_rresp == AXI_SLVERR,
      s0_axi_rresp == AXI_SLVERR
    }),
    .axi_bvalid({s3_axi_bvalid, s2_axi_bvalid, s1_axi_bvalid, s0_axi_bvalid}),
    .axi_bready({s3_axi_bready, s2_axi_bready, s1_axi_bready, s0_axi_bready}),
    .axi_bslverr({
      s3_axi_bresp == AXI_SLVERR,
      s2_axi_bresp == AXI_SLVERR,
      s1_axi_bresp == AXI_SLVERR,
      s0_axi_bresp == AXI_SLVERR
    }),
    .irq(irq),
    .err_logged(u_maint.u_log.class_hit),
    .replay_full({
      u_tag.g_bank[3].u_bank.u_replay.free_count == '0,
      u_tag.g_bank[2].u_bank.u_replay.free_count == '0,
      u_tag.g_bank[1].u_bank.u_replay.free_count == '0,
      u_tag.g_bank[0].u_bank.u_replay.free_count == '0
    }),
    .rd_trk_full({
      &u_mshr.g_bank[3].u_bank.busy,
      &u_mshr.g_bank[2].u_bank.busy,
      &u_mshr.g_bank[1].u_bank.busy,
      &u_mshr.g_bank[0].u_bank.busy
    }),
    .wr_trk_full(&u_wb.busy),
    .snp_trk_full(&u_snp.busy)
);
