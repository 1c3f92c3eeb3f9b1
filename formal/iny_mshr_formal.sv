// Proof harness for the read trackers of one bank: host, bank pipeline and data bank around the read CQIDs.
module iny_mshr_formal
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // bank pipeline
    input logic      alloc_valid,
    input rd_alloc_t alloc,
    input logic      install_ready,
    input logic      retire_valid,
    input rd_trk_t   retire_idx,
    input logic      fill_rd_valid,
    input rd_trk_t   fill_rd_idx,
    input logic      err_taken,
    input logic      age_tick,

    // host
    input logic      [1:0] rsp_valid,
    input rd_trk_t         rsp_idx     [2],
    input go_state_e       rsp_go_state[2],
    input logic            data_valid,
    input rd_trk_t         data_idx,
    input logic            data_poison,
    input logic            req_ready
);

  localparam int unsigned Bank = 2;
  localparam int unsigned NumTrk = RdTrkPerBank;

  typedef logic [NumTrk-1:0] trk_vec_t;

  // UNIT UNDER PROOF
  logic       match_valid;
  rd_trk_t    match_idx;
  trk_vec_t   busy;
  trk_vec_t   go_received;
  trk_vec_t   data_received;
  trk_vec_t   expect_no_data;
  trk_vec_t   shared_only;
  trk_vec_t   own;
  trk_vec_t   orphaned;
  logic       free_valid;
  logic       install_valid;
  install_t   install;
  line_data_t fill_rd_data;
  logic       req_valid;
  d2h_req_t   req;
  logic       err_valid;
  err_event_t err;

  iny_mshr_bank #(
      .Bank(Bank)
  ) u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort         (1'b0),
      .age_tick      (age_tick),
      .lookup_valid  (1'b0),
      .lookup_line   ('0),
      .match_valid   (match_valid),
      .match_idx     (match_idx),
      .busy          (busy),
      .go_received   (go_received),
      .data_received (data_received),
      .expect_no_data(expect_no_data),
      .shared_only   (shared_only),
      .own           (own),
      .orphaned      (orphaned),
      .free_valid    (free_valid),
      .alloc_valid   (alloc_valid),
      .alloc         (alloc),
      .install_valid (install_valid),
      .install_ready (install_ready),
      .install       (install),
      .retire_valid  (retire_valid),
      .retire_idx    (retire_idx),
      .rsp_valid     (rsp_valid),
      .rsp_idx       (rsp_idx),
      .rsp_go_state  (rsp_go_state),
      .data_valid    (data_valid),
      .data_idx      (data_idx),
      .data          ('0),
      .data_poison   (data_poison),
      .fill_rd_valid (fill_rd_valid),
      .fill_rd_idx   (fill_rd_idx),
      .fill_rd_data  (fill_rd_data),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req           (req),
      .err_valid     (err_valid),
      .err           (err),
      .err_taken     (err_taken)
  );

  // OBSERVED EVENTS
  logic    started = 1'b0;  // proof start only, the unit itself is reset
  logic    live;
  logic    req_fire;
  logic    req_in_bank;
  rd_trk_t req_trk;
  logic    install_fire;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign live = started && rst_n;
  assign req_fire = req_valid && req_ready;
  assign req_in_bank = (req.cqid[CqidW-1:8] == '0) && (req.cqid[6+:BankW] == bank_t'(Bank)) &&
      (req.cqid[5:0] < 6'(NumTrk));
  assign req_trk = rd_trk_t'(req.cqid[5:0]);
  assign install_fire = install_valid && install_ready;

  // HOST MODEL
  // A read CQID is open from its D2H Req to its last H2D message, the GO and, unless RdOwnNoData, the data.
  trk_vec_t host_open;
  trk_vec_t host_go;
  trk_vec_t host_data;
  trk_vec_t host_no_data;
  trk_vec_t go_now;
  trk_vec_t data_now;
  trk_vec_t host_last;

  always_comb begin
    go_now   = '0;
    data_now = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane]) go_now[rsp_idx[lane]] = 1'b1;
    end
    if (data_valid) data_now[data_idx] = 1'b1;
    host_last = host_open & (host_go | go_now) & (host_data | data_now | host_no_data) & (go_now | data_now);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_open    <= '0;
      host_go      <= '0;
      host_data    <= '0;
      host_no_data <= '0;
    end else begin
      host_go   <= host_go | go_now;
      host_data <= host_data | data_now;
      host_open <= host_open & ~host_last;
      if (req_fire) begin
        host_open[req_trk]    <= 1'b1;
        host_go[req_trk]      <= 1'b0;
        host_data[req_trk]    <= 1'b0;
        host_no_data[req_trk] <= (req.opcode == D2H_RD_OWN_NO_DATA);
      end
    end
  end

  // BANK HISTORY
  // The bank retires a tracker at the S3 of an install it took, once per install.
  trk_vec_t installed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      installed <= '0;
    end else begin
      if (retire_valid) installed[retire_idx] <= 1'b0;
      if (install_fire && !install.timeout) installed[install.rd_trk] <= 1'b1;
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!started) begin
      // Reset, clock and reset
      reset_first : assume (!rst_n);
    end
    if (started) begin
      // Reset and link recovery: the proof runs inside one link-active period
      link_stays_up : assume (rst_n);
    end
    if (live) begin
      // Trackers and CQIDs: S3 allocates only a free tracker, with a read opcode
      alloc_when_free : assume (!alloc_valid || free_valid);
      alloc_read_opcode : assume (alloc.opcode <= D2H_RD_OWN_NO_DATA);
      // Bank pipeline, S3: a tracker retires at the S3 of an install taken from it
      retire_after_install : assume (!retire_valid || installed[retire_idx]);
      // CQID map: H2D messages and bank indices name trackers of this bank
      index_range :
      assume ((32'(data_idx) < NumTrk) && (32'(retire_idx) < NumTrk) && (32'(fill_rd_idx) < NumTrk) &&
          (32'(rsp_idx[0]) < NumTrk) && (32'(rsp_idx[1]) < NumTrk));
      // Two-lane channels: lane 1 only with lane 0
      rsp_lane_order : assume (!rsp_valid[1] || rsp_valid[0]);
      rsp_one_go : assume (!(rsp_valid[1] && (rsp_idx[0] == rsp_idx[1])));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_env
    always_comb begin
      if (live) begin
        // Legal answers: one GO for an open read CQID
        go_open : assume (!rsp_valid[lane] || (host_open[rsp_idx[lane]] && !host_go[rsp_idx[lane]]));
      end
    end
  end

  always_comb begin
    if (live) begin
      // Legal answers: one H2D Data for an open read CQID that expects data
      data_open : assume (!data_valid || (host_open[data_idx] && !host_data[data_idx] && !host_no_data[data_idx]));
    end
  end

  // PROPERTIES
`ifdef INY_PROVE_RD_CQID
  always_comb begin
    if (live && req_fire) begin
      rd_cqid_in_bank : assert (req_in_bank);
      rd_cqid_once : assert (!host_open[req_trk]);
    end
  end
`endif

`ifdef INY_COVER
  always_comb begin
    if (live) begin
      cover_reuse : cover (req_fire && host_go[req_trk] && host_data[req_trk]);
    end
  end
`endif

endmodule
