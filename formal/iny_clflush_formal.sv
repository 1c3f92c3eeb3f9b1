// Proof harness for the CLFlush trackers and CacheFlushed: host, banks and flush control around their CQIDs.
module iny_clflush_formal
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // banks and maintenance
    input logic       [NumBanks-1:0] alloc_req,
    input logic       [NumBanks-1:0] alloc_valid,
    input line_addr_t                alloc_line,
    input logic                      flush_hold,
    input logic                      tick,
    input logic                      cache_flushed_start,

    // host
    input logic     [1:0] rsp_valid,
    input logic     [1:0] rsp_cache_flushed,
    input clf_trk_t       rsp_idx          [2],
    input logic           req_ready
);

  localparam int unsigned NumCqid = NumClfTrk + 1;  // CLFlush trackers, then CacheFlushed
  localparam int unsigned CqidIdxW = $clog2(NumCqid);

  typedef logic [NumCqid-1:0] cqid_vec_t;

  // UNIT UNDER PROOF
  logic        [ NumBanks-1:0] match_valid;
  clf_trk_t                    match_idx               [NumBanks];
  logic        [ NumBanks-1:0] alloc_gnt;
  clf_trk_t                    alloc_idx;
  line_addr_t                  alloc_lines             [NumBanks];
  port_t                       alloc_ports             [NumBanks];
  burst_t                      alloc_bursts            [NumBanks];
  line_addr_t                  lookup_lines            [NumBanks];
  logic        [NumClfTrk-1:0] busy;
  logic        [NumClfTrk-1:0] retiring;
  logic        [NumClfTrk-1:0] expect_go;
  logic        [NumClfTrk-1:0] orphaned;
  logic                        cache_flushed_busy;
  logic                        cache_flushed_expect_go;
  logic                        cache_flushed_done;
  logic                        cache_flushed_orphaned;
  logic                        cache_flushed_timeout;
  logic                        req_valid;
  d2h_req_t                    req;
  logic                        cmpl_valid;
  completion_t                 cmpl;
  logic        [          1:0] err_valid;
  err_event_t                  err                     [       2];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      alloc_lines[b]  = alloc_line;
      alloc_ports[b]  = '0;
      alloc_bursts[b] = '0;
      lookup_lines[b] = '0;
    end
  end

  iny_clflush u_clflush (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .link_active            (1'b1),
      .flush_hold             (flush_hold),
      .tick                   (tick),
      .lookup_valid           ('0),
      .lookup_line            (lookup_lines),
      .match_valid            (match_valid),
      .match_idx              (match_idx),
      .alloc_req              (alloc_req),
      .alloc_gnt              (alloc_gnt),
      .alloc_idx              (alloc_idx),
      .alloc_valid            (alloc_valid),
      .alloc_line             (alloc_lines),
      .alloc_port             (alloc_ports),
      .alloc_burst            (alloc_bursts),
      .busy                   (busy),
      .retiring               (retiring),
      .expect_go              (expect_go),
      .orphaned               (orphaned),
      .cache_flushed_start    (cache_flushed_start),
      .cache_flushed_busy     (cache_flushed_busy),
      .cache_flushed_expect_go(cache_flushed_expect_go),
      .cache_flushed_done     (cache_flushed_done),
      .cache_flushed_orphaned (cache_flushed_orphaned),
      .cache_flushed_timeout  (cache_flushed_timeout),
      .rsp_valid              (rsp_valid),
      .rsp_cache_flushed      (rsp_cache_flushed),
      .rsp_idx                (rsp_idx),
      .req_valid              (req_valid),
      .req_ready              (req_ready),
      .req                    (req),
      .cmpl_valid             (cmpl_valid),
      .cmpl                   (cmpl),
      .err_valid              (err_valid),
      .err                    (err)
  );

  // OBSERVED EVENTS
  logic                started = 1'b0;  // proof start only, the unit itself is reset
  logic                live;
  logic                req_fire;
  logic                req_in_range;
  logic [CqidIdxW-1:0] req_slot;
  logic [CqidIdxW-1:0] rsp_slot                                                      [2];

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign live = started && rst_n;
  assign req_fire = req_valid && req_ready;
  assign req_in_range = (req.cqid >= cqid_t'(CqidClfBase)) && (req.cqid <= cqid_t'(CqidCacheFlushed));
  assign req_slot = CqidIdxW'(req.cqid - cqid_t'(CqidClfBase));

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      rsp_slot[lane] = rsp_cache_flushed[lane] ? CqidIdxW'(NumClfTrk) : CqidIdxW'(rsp_idx[lane]);
    end
  end

  // HOST MODEL
  // CLFlush and CacheFlushed CQIDs are open from the D2H Req to their GO-I.
  cqid_vec_t host_open;
  cqid_vec_t go_now;

  always_comb begin
    go_now = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_valid[lane]) go_now[rsp_slot[lane]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_open <= '0;
    end else begin
      host_open <= host_open & ~go_now;
      if (req_fire) host_open[req_slot] <= 1'b1;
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
      // Flush and CLFlush: a grant is used in S3 of the bank it went to, or not at all
      alloc_on_grant : assume ((alloc_valid & ~alloc_gnt) == '0);
      // Whole-cache flush: CacheFlushed starts once per flush, after the last one has ended
      flush_start_idle : assume (!cache_flushed_start || (!cache_flushed_busy && !host_open[NumClfTrk]));
      // Two-lane channels: lane 1 only with lane 0, one GO-I per CQID
      rsp_lane_order : assume (!rsp_valid[1] || rsp_valid[0]);
      rsp_one_go : assume (!(rsp_valid[1] && (rsp_slot[0] == rsp_slot[1])));
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_env
    always_comb begin
      if (live) begin
        // Legal answers: one GO-I for an open CLFlush or CacheFlushed CQID
        go_open : assume (!rsp_valid[lane] || host_open[rsp_slot[lane]]);
      end
    end
  end

  // PROPERTIES
`ifdef INY_PROVE_CLF_CQID
  always_comb begin
    if (live && req_fire) begin
      clf_cqid_in_range : assert (req_in_range);
      clf_cqid_once : assert (!host_open[req_slot]);
    end
  end
`endif

`ifdef INY_COVER
  cqid_vec_t fired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fired <= '0;
    end else if (req_fire) begin
      fired[req_slot] <= 1'b1;
    end
  end

  always_comb begin
    if (live) begin
      cover_reuse : cover (req_fire && fired[req_slot] && (req_slot != CqidIdxW'(NumClfTrk)));
      cover_cache_flushed : cover (req_fire && (req_slot == CqidIdxW'(NumClfTrk)));
    end
  end
`endif

endmodule
