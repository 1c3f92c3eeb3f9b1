// CLFlush trackers and the CacheFlushed request on the maintenance request lane.
module iny_clflush
  import iny_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_active,
    input logic flush_hold,
    input logic tick,

    // S1 lookup, match registered for S2
    input  logic       [NumBanks-1:0] lookup_valid,
    input  line_addr_t                lookup_line [NumBanks],
    output logic       [NumBanks-1:0] match_valid,
    output clf_trk_t                  match_idx   [NumBanks],

    // S2 request, S3 allocation
    input  logic       [NumBanks-1:0] alloc_req,
    output logic       [NumBanks-1:0] alloc_gnt,
    output clf_trk_t                  alloc_idx,
    input  logic       [NumBanks-1:0] alloc_valid,
    input  line_addr_t                alloc_line [NumBanks],
    input  port_t                     alloc_port [NumBanks],
    input  burst_t                    alloc_burst[NumBanks],

    // tracker flags
    output logic       [NumClfTrk-1:0] busy,
    output logic       [NumClfTrk-1:0] retiring,
    output logic       [NumClfTrk-1:0] expect_go,               // busy and no GO-I seen
    output logic       [NumClfTrk-1:0] orphaned,
    output line_addr_t                 tracker_line[NumClfTrk],

    // CacheFlushed
    input  logic cache_flushed_start,
    output logic cache_flushed_busy,
    output logic cache_flushed_expect_go,
    output logic cache_flushed_done,
    output logic cache_flushed_orphaned,
    output logic cache_flushed_timeout,

    // GO-I from the H2D Rsp lanes
    input logic     [1:0] rsp_valid,
    input logic     [1:0] rsp_cache_flushed,
    input clf_trk_t       rsp_idx          [2],

    // D2H request lane
    output logic     req_valid,
    input  logic     req_ready,
    output d2h_req_t req,

    // completion lane
    output logic        cmpl_valid,
    output completion_t cmpl,

    // TIMEOUT log, CLFlush tracker then CacheFlushed
    output logic       [1:0] err_valid,
    output err_event_t       err      [2]
);

  localparam int unsigned AgeW = 3;

  logic abort;
  logic [NumClfTrk-1:0] sent;  // request loaded into the output stage
  logic [NumClfTrk-1:0] go_seen;
  line_addr_t line[NumClfTrk];
  port_t port[NumClfTrk];
  burst_t burst[NumClfTrk];
  logic cf_sent;
  logic cf_go;

  assign abort = !link_active;

  // ALLOCATION GRANT
  // The S2 requests are registered and arbitrated in the cycle their ops reach S3, so the grant
  // depends only on flops here and no bank's S3 waits on another bank's logic.
  logic [NumBanks-1:0] req_q;
  logic [NumClfTrk-1:0] free_vec;
  clf_trk_t free_idx;
  logic [NumBanks-1:0] eligible;
  logic [NumBanks-1:0] grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= alloc_req;
    end
  end

  always_comb begin
    free_vec = ~busy;
    free_idx = '0;
    for (int i = NumClfTrk - 1; i >= 0; i--) begin
      if (free_vec[i]) free_idx = clf_trk_t'(i);
    end
  end

  assign eligible = ((free_vec != '0) && link_active && !flush_hold) ? req_q : '0;

  iny_rr_arb #(
      .Width(NumBanks)
  ) u_alloc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(eligible),
      .advance(eligible != '0),
      .grant  (grant)
  );

  assign alloc_gnt = grant;
  assign alloc_idx = free_idx;

  // TRACKER STATE
  logic             alloc_any;
  line_addr_t       alloc_pick_line;
  port_t            alloc_pick_port;
  burst_t           alloc_pick_burst;
  logic       [1:0] cf_rsp;
  logic             load;
  logic             load_cf;
  clf_trk_t         load_idx;
  logic             retire_any;
  clf_trk_t         retire_idx;
  logic             timeout_take;
  clf_trk_t         timeout_idx;

  always_comb begin
    alloc_any = 1'b0;
    alloc_pick_line = '0;
    alloc_pick_port = '0;
    alloc_pick_burst = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (alloc_valid[b]) begin
        alloc_any = 1'b1;
        alloc_pick_line = alloc_line[b];
        alloc_pick_port = alloc_port[b];
        alloc_pick_burst = alloc_burst[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      sent <= '0;
      go_seen <= '0;
      orphaned <= '0;
    end else begin
      if (alloc_any) begin
        busy[free_idx] <= 1'b1;
        sent[free_idx] <= 1'b0;
        go_seen[free_idx] <= 1'b0;
      end
      if (load && !load_cf) sent[load_idx] <= 1'b1;
      for (int lane = 0; lane < 2; lane++) begin
        if (rsp_valid[lane] && !rsp_cache_flushed[lane]) go_seen[rsp_idx[lane]] <= 1'b1;
      end
      if (timeout_take) orphaned[timeout_idx] <= 1'b1;
      if (retire_any) begin
        busy[retire_idx] <= 1'b0;
        orphaned[retire_idx] <= 1'b0;
      end
    end
  end

  // TRACKER TIMEOUTS
  // Ages stop at 7, and a tracker still without its GO-I at the next tick times out.
  logic [AgeW-1:0] age[NumClfTrk];
  logic [NumClfTrk-1:0] timeout_waiting;
  logic [NumClfTrk-1:0] timed_out;
  logic [NumClfTrk-1:0] timeout_ready;

  assign timeout_waiting = busy & ~go_seen & ~orphaned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed_out <= '0;
      for (int i = 0; i < NumClfTrk; i++) begin
        age[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumClfTrk; i++) begin
        if ((alloc_any && (free_idx == clf_trk_t'(i))) || abort) begin
          age[i] <= '0;
          timed_out[i] <= 1'b0;
        end else begin
          if (tick && busy[i] && (age[i] != '1)) age[i] <= age[i] + 1'b1;
          if (tick && timeout_waiting[i] && (age[i] == '1)) timed_out[i] <= 1'b1;
          if ((timeout_take && (timeout_idx == clf_trk_t'(i))) || (retire_any && (retire_idx == clf_trk_t'(i)))) begin
            timed_out[i] <= 1'b0;
          end
        end
      end
    end
  end

  assign timeout_ready = timed_out & timeout_waiting;
  assign timeout_take  = !abort && !retire_any && (timeout_ready != '0);

  always_comb begin
    timeout_idx = '0;
    for (int i = NumClfTrk - 1; i >= 0; i--) begin
      if (timeout_ready[i]) timeout_idx = clf_trk_t'(i);
    end
  end

  assign tracker_line = line;

  always_ff @(posedge clk) begin
    if (alloc_any) begin
      line[free_idx]  <= alloc_pick_line;
      port[free_idx]  <= alloc_pick_port;
      burst[free_idx] <= alloc_pick_burst;
    end
  end

  // LOOKUP
  for (genvar b = 0; b < NumBanks; b++) begin : g_lookup
    logic [NumClfTrk-1:0] line_hit;
    always_comb begin
      for (int i = 0; i < NumClfTrk; i++) begin
        line_hit[i] = busy[i] && (line[i] == lookup_line[b]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        match_valid[b] <= 1'b0;
      end else begin
        match_valid[b] <= lookup_valid[b] && (line_hit != '0);
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < NumClfTrk; i++) begin
        if (line_hit[i]) match_idx[b] <= clf_trk_t'(i);
      end
    end
  end

  // CACHEFLUSHED
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      cf_rsp[lane] = rsp_valid[lane] && rsp_cache_flushed[lane];
    end
  end

  // The CacheFlushed request ages like a tracker. Once it times out it stays busy as an orphan until
  // its late GO-I, and the flush has already ended with an error.
  logic [AgeW-1:0] cf_age;

  assign cache_flushed_timeout = tick && cache_flushed_busy && !cf_go && !cache_flushed_orphaned &&
      (cf_age == '1) && !abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_flushed_busy <= 1'b0;
      cache_flushed_orphaned <= 1'b0;
      cf_sent <= 1'b0;
      cf_go <= 1'b0;
      cf_age <= '0;
    end else if (abort) begin
      cache_flushed_busy <= 1'b0;
      cache_flushed_orphaned <= 1'b0;
      cf_sent <= 1'b0;
      cf_go <= 1'b0;
      cf_age <= '0;
    end else if (cache_flushed_start) begin
      cache_flushed_busy <= 1'b1;
      cache_flushed_orphaned <= 1'b0;
      cf_sent <= 1'b0;
      cf_go <= 1'b0;
      cf_age <= '0;
    end else begin
      if (load && load_cf) cf_sent <= 1'b1;
      if (cf_rsp != '0) cf_go <= 1'b1;
      if (tick && cache_flushed_busy && (cf_age != '1)) cf_age <= cf_age + 1'b1;
      if (cache_flushed_timeout) cache_flushed_orphaned <= 1'b1;
      if (cf_go) begin
        cache_flushed_busy <= 1'b0;
        cache_flushed_orphaned <= 1'b0;
      end
    end
  end

  assign cache_flushed_done = cache_flushed_busy && cf_go && !cache_flushed_orphaned;
  assign cache_flushed_expect_go = cache_flushed_busy && !cf_go;
  assign expect_go = busy & ~go_seen;

  // REQUEST OUTPUT STAGE
  // The stage holds a request until the scheduler takes it, so valid and payload stay stable.
  logic [NumClfTrk-1:0] waiting;
  logic out_valid;
  d2h_req_t out_req;

  assign waiting = busy & ~sent;

  always_comb begin
    load_idx = '0;
    for (int i = NumClfTrk - 1; i >= 0; i--) begin
      if (waiting[i]) load_idx = clf_trk_t'(i);
    end
  end

  assign load_cf = (waiting == '0);
  assign load = link_active && (!out_valid || req_ready) &&
      ((waiting != '0) || (cache_flushed_busy && !cf_sent && !cache_flushed_start));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (abort) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (req_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      if (load_cf) begin
        out_req <= '{opcode: D2H_CACHE_FLUSHED, cqid: cqid_t'(CqidCacheFlushed), line: '0};
      end else begin
        out_req <= '{opcode: D2H_CL_FLUSH, cqid: cqid_t'(CqidClfBase) + cqid_t'(load_idx), line: line[load_idx]};
      end
    end
  end

  assign req_valid = out_valid;
  assign req = out_req;

  // RETIREMENT AND COMPLETION
  // One tracker retires or times out per cycle on the single completion lane, and retirement goes
  // first. Recovery aborts every tracker with an error completion. An orphan retires without one.
  logic [NumClfTrk-1:0] retire_ready;
  clf_trk_t cmpl_idx;

  assign retire_ready = busy & (abort ? '1 : go_seen);
  assign retire_any   = (retire_ready != '0);

  always_comb begin
    retire_idx = '0;
    for (int i = NumClfTrk - 1; i >= 0; i--) begin
      if (retire_ready[i]) retire_idx = clf_trk_t'(i);
    end
  end

  always_comb begin
    retiring = '0;
    if (retire_any) retiring[retire_idx] = 1'b1;
  end

  assign cmpl_idx = retire_any ? retire_idx : timeout_idx;
  assign cmpl_valid = (retire_any && !orphaned[retire_idx]) || timeout_take;
  assign cmpl = '{port: port[cmpl_idx], burst: burst[cmpl_idx], error: abort || timeout_take, weak_write: 1'b0};

  // TIMEOUT EVENTS
  // Trackers log lowest index first. The CacheFlushed event is held until no tracker has a timeout
  // left to log, so it comes after those of the same tick and the log sees one event a cycle.
  logic cf_log_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cf_log_pending <= 1'b0;
    end else if (cache_flushed_timeout) begin
      cf_log_pending <= 1'b1;
    end else if (err_valid[1]) begin
      cf_log_pending <= 1'b0;
    end
  end

  assign err_valid[0] = timeout_take;
  assign err[0] = '{
          err_class: ERR_TIMEOUT,
          tag: cqid_t'(CqidClfBase) + cqid_t'(timeout_idx),
          line: line[timeout_idx]
      };
  assign err_valid[1] = cf_log_pending && (timeout_ready == '0);
  assign err[1] = '{err_class: ERR_TIMEOUT, tag: cqid_t'(CqidCacheFlushed), line: '0};

endmodule
