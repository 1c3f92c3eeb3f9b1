// Read trackers of one bank with their flags, line CAM, free list and install stage.
module iny_mshr_bank
  import iny_pkg::*;
#(
    parameter int unsigned Bank = 0
) (
    input logic clk,
    input logic rst_n,
    input logic abort,    // link down: every busy tracker installs as an abort
    input logic age_tick, // one TIMEOUT_TICK period has passed

    // same-line lookup
    input  logic       lookup_valid,
    input  line_addr_t lookup_line,
    output logic       match_valid,
    output rd_trk_t    match_idx,

    // tracker flags
    output logic       [RdTrkPerBank-1:0] busy,
    output logic       [RdTrkPerBank-1:0] go_received,
    output logic       [RdTrkPerBank-1:0] data_received,
    output logic       [RdTrkPerBank-1:0] expect_no_data,
    output logic       [RdTrkPerBank-1:0] shared_only,
    output logic       [RdTrkPerBank-1:0] own,
    output logic       [RdTrkPerBank-1:0] orphaned,
    output logic       [RdTrkPerBank-1:0] at_limit,        // the next tick times it out unless its messages are in
    output logic       [RdTrkPerBank-1:0] data_done,
    output rt_change_t                    change,          // registered, for the bank S3

    // allocation
    output logic      free_valid,
    input  logic      alloc_valid,
    input  rd_alloc_t alloc,
    output rd_trk_t   alloc_idx,

    // install and retirement
    output logic     install_valid,
    input  logic     install_ready,
    output install_t install,
    input  logic     retire_valid,
    input  rd_trk_t  retire_idx,

    // H2D responses and data of this bank
    input logic       [1:0] rsp_valid,
    input rd_trk_t          rsp_idx     [2],
    input go_state_e        rsp_go_state[2],
    input logic             data_valid,
    input rd_trk_t          data_idx,
    input line_data_t       data,
    input logic             data_poison,

    // fill buffer reads
    input  logic       fill_rd_valid,
    input  rd_trk_t    fill_rd_idx,
    output line_data_t fill_rd_data,

    // D2H request
    output logic     req_valid,
    input  logic     req_ready,
    output d2h_req_t req,

    // error events
    output logic       err_valid,
    output err_event_t err,
    input  logic       err_taken
);

  localparam int unsigned NumTrk = RdTrkPerBank;
  localparam int unsigned AgeW = 3;
  localparam int unsigned AgeLimit = 7;  // the next tick is the eighth and times the tracker out

  typedef logic [AgeW-1:0] age_t;

  // Install payload kept in a register file. The line is a second copy of the CAM entry, read
  // here to avoid a 64-way line multiplexer on the install path.
  typedef struct packed {
    line_addr_t line;
    way_t       way;
    lop_kind_e  kind;
    logic       full;
    port_t      port;
    rob_slot_t  rob_slot;
    wbuf_idx_t  wbuf_idx;
    burst_t     burst;
    logic       no_allocate;
  } trk_fields_t;

  // TRACKER STATE
  logic [NumTrk-1:0] busy_q;
  logic [NumTrk-1:0] go_q;
  logic [NumTrk-1:0] data_q;
  logic [NumTrk-1:0] queued_q;  // picked for an install
  logic [NumTrk-1:0] no_data_q;
  logic [NumTrk-1:0] shared_q;
  logic [NumTrk-1:0] own_q;
  logic [NumTrk-1:0] poison_q;
  logic [NumTrk-1:0] orphaned_q;  // timed out, waits for its late messages
  logic [NumTrk-1:0] timeout_due_q;  // timed out, timeout install not yet picked
  logic [NumTrk-1:0] reads_fill_q;  // the last install taken reads the fill entry
  age_t age_q[NumTrk];
  go_state_e go_state_q[NumTrk];
  line_addr_t line_q[NumTrk];

  logic install_pick;
  rd_trk_t install_pick_idx;
  rd_trk_t free_idx;  // tracker taken by the next allocation
  logic [NumTrk-1:0] go_applied;
  logic [NumTrk-1:0] data_applied;
  logic [NumTrk-1:0] install_complete;
  logic [NumTrk-1:0] waiting;
  logic [NumTrk-1:0] age_step;
  logic [NumTrk-1:0] timeout_now;
  logic timeout_taken;
  logic install_taken;
  logic read_abort;
  logic read_timeout;
  rd_trk_t read_idx;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      go_applied[i] = (rsp_valid[0] && (rsp_idx[0] == rd_trk_t'(i))) || (rsp_valid[1] && (rsp_idx[1] == rd_trk_t'(i)));
      data_applied[i] = data_valid && (data_idx == rd_trk_t'(i));
    end
  end

  // AGE AND TIMEOUT
  // A tracker ages while it still waits for a host message. A tracker that has everything, or
  // has been picked for its install, is not waiting on the host and never times out.
  assign install_complete = (go_q | go_applied) & (data_q | data_applied | no_data_q);
  assign waiting = busy_q & ~orphaned_q & ~queued_q & ~install_complete & {NumTrk{!abort}};

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      at_limit[i] = busy_q[i] && !orphaned_q[i] && !queued_q[i] && (age_q[i] == age_t'(AgeLimit));
      age_step[i] = age_tick && waiting[i] && (age_q[i] != age_t'(AgeLimit));
      timeout_now[i] =
          rt_times_out(age_tick, abort, at_limit[i], go_q[i] || go_applied[i], data_done[i] || data_applied[i]);
    end
  end

  assign data_done = data_q | no_data_q;

  assign timeout_taken = install_taken && read_timeout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= '0;
      go_q          <= '0;
      data_q        <= '0;
      queued_q      <= '0;
      no_data_q     <= '0;
      shared_q      <= '0;
      own_q         <= '0;
      orphaned_q    <= '0;
      timeout_due_q <= '0;
      reads_fill_q  <= '0;
      for (int i = 0; i < NumTrk; i++) age_q[i] <= '0;
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        if (alloc_valid && (free_idx == rd_trk_t'(i))) begin
          busy_q[i]        <= 1'b1;
          go_q[i]          <= 1'b0;
          data_q[i]        <= 1'b0;
          queued_q[i]      <= 1'b0;
          no_data_q[i]     <= (alloc.opcode == D2H_RD_OWN_NO_DATA);
          shared_q[i]      <= (alloc.opcode == D2H_RD_SHARED);
          own_q[i]         <= (alloc.opcode == D2H_RD_OWN) || (alloc.opcode == D2H_RD_OWN_NO_DATA);
          orphaned_q[i]    <= 1'b0;
          timeout_due_q[i] <= 1'b0;
          age_q[i]         <= '0;
        end else if (retire_valid && (retire_idx == rd_trk_t'(i))) begin
          busy_q[i]        <= 1'b0;
          go_q[i]          <= 1'b0;
          data_q[i]        <= 1'b0;
          queued_q[i]      <= 1'b0;
          orphaned_q[i]    <= 1'b0;
          timeout_due_q[i] <= 1'b0;
        end else begin
          if (go_applied[i]) go_q[i] <= 1'b1;
          if (data_applied[i]) data_q[i] <= 1'b1;
          if (age_step[i]) age_q[i] <= age_q[i] + 1'b1;
          if (timeout_now[i]) begin
            orphaned_q[i]    <= 1'b1;
            timeout_due_q[i] <= 1'b1;
          end

          // The timeout install leaves the tracker waiting, so it can be picked again.
          if (install_pick && (install_pick_idx == rd_trk_t'(i))) begin
            queued_q[i]      <= 1'b1;
            timeout_due_q[i] <= 1'b0;
          end else if (timeout_taken && (read_idx == rd_trk_t'(i))) begin
            queued_q[i] <= 1'b0;
          end
        end

        if (install_taken && !read_timeout && (read_idx == rd_trk_t'(i))) begin
          reads_fill_q[i] <= !read_abort && !no_data_q[i];
        end
      end
    end
  end

  // GO state, poison and the CAM line are payload, valid while busy
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrk; i++) begin
      if (alloc_valid && (free_idx == rd_trk_t'(i))) line_q[i] <= alloc.line;
      for (int lane = 0; lane < 2; lane++) begin
        if (rsp_valid[lane] && (rsp_idx[lane] == rd_trk_t'(i))) go_state_q[i] <= rsp_go_state[lane];
      end
      if (data_valid && (data_idx == rd_trk_t'(i))) poison_q[i] <= data_poison;
    end
  end

  assign busy           = busy_q;
  assign go_received    = go_q;
  assign data_received  = data_q;
  assign expect_no_data = no_data_q;
  assign shared_only    = shared_q;
  assign own            = own_q;
  assign orphaned       = orphaned_q;

  // CHANGES FOR THE BANK S3
  logic    [1:0] change_go_valid;
  rd_trk_t [1:0] change_go_idx;
  logic          change_data_valid;
  rd_trk_t       change_data_idx;
  logic          change_tick;
  logic          change_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_go_valid   <= '0;
      change_data_valid <= 1'b0;
      change_tick       <= 1'b0;
      change_abort      <= 1'b0;
    end else begin
      change_go_valid   <= rsp_valid;
      change_data_valid <= data_valid;
      change_tick       <= age_tick;
      change_abort      <= abort;
    end
  end

  always_ff @(posedge clk) begin
    change_go_idx   <= {rsp_idx[1], rsp_idx[0]};
    change_data_idx <= data_idx;
  end

  assign change = '{
          go_valid: change_go_valid,
          go_idx: change_go_idx,
          data_valid: change_data_valid,
          data_idx: change_data_idx,
          tick: change_tick,
          link_abort: change_abort
      };

  // FREE LIST
  // The list is filled with every index after reset, one per cycle, so nothing is free until then.
  logic                           init_active;
  rd_trk_t                        init_idx;
  logic                           free_push;
  rd_trk_t                        free_push_idx;
  logic                           free_not_empty;
  logic                           free_full;
  logic    [$clog2(NumTrk+1)-1:0] free_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_active <= 1'b1;
      init_idx    <= '0;
    end else if (init_active) begin
      init_idx <= init_idx + 1'b1;
      if (init_idx == rd_trk_t'(NumTrk - 1)) init_active <= 1'b0;
    end
  end

  assign free_push     = init_active || retire_valid;
  assign free_push_idx = init_active ? init_idx : retire_idx;

  iny_fifo #(
      .Depth(NumTrk),
      .Width($bits(rd_trk_t))
  ) u_free_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_push),
      .push_data(free_push_idx),
      .pop      (alloc_valid),
      .head     (free_idx),
      .not_empty(free_not_empty),
      .full     (free_full),
      .count    (free_count)
  );

  assign free_valid = free_not_empty && !init_active;
  assign alloc_idx  = free_idx;

  // D2H REQUESTS
  iny_mshr_req #(
      .Bank(Bank)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .alloc_valid  (alloc_valid),
      .alloc_idx    (free_idx),
      .alloc_opcode (alloc.opcode),
      .alloc_line   (alloc.line),
      .retire_valid (retire_valid),
      .retire_idx   (retire_idx),
      .reads_fill   (reads_fill_q),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_idx  (fill_rd_idx),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req)
  );

  // SAME-LINE CAM
  logic [NumTrk-1:0] line_hit;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      line_hit[i] = busy_q[i] && (line_q[i] == lookup_line);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid <= 1'b0;
    end else begin
      match_valid <= lookup_valid && (line_hit != '0);
    end
  end

  always_ff @(posedge clk) begin
    match_idx <= rd_trk_of_onehot(line_hit);
  end

  // TRACKER FIELDS
  trk_fields_t alloc_fields;
  trk_fields_t rf_rd_fields;
  logic        fields_rd_en;
  rd_trk_t     fields_rd_idx;

  assign alloc_fields = '{
          line: alloc.line,
          way: alloc.way,
          kind: alloc.kind,
          full: alloc.full,
          port: alloc.port,
          rob_slot: alloc.rob_slot,
          wbuf_idx: alloc.wbuf_idx,
          burst: alloc.burst,
          no_allocate: alloc.no_allocate
      };

  iny_rf_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_fields_t))
  ) u_fields (
      .clk    (clk),
      .rd_en  (fields_rd_en),
      .rd_addr(fields_rd_idx),
      .rd_data(rf_rd_fields),
      .wr_en  (alloc_valid),
      .wr_addr(free_idx),
      .wr_data(alloc_fields),
      .wr_mask('1)
  );

  // INSTALL PICK
  // A fill may be picked in the cycle its last GO or data is applied. The pick reads the register
  // file at once and is made only when the read stage is free or drains this cycle.
  logic read_free;
  logic read_valid;
  logic read_has_err;
  logic err_slot_free;
  logic pick_timeout;
  logic pick_orphan;

  assign err_slot_free = !err_valid && !(install_taken && read_has_err);

  iny_mshr_pick u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .busy            (busy_q),
      .go_received     (go_q),
      .data_done       (data_done),
      .queued          (queued_q),
      .orphaned        (orphaned_q),
      .timeout_due     (timeout_due_q),
      .rsp_valid       (rsp_valid),
      .rsp_idx         (rsp_idx),
      .data_valid      (data_valid),
      .data_idx        (data_idx),
      .read_free       (read_free),
      .err_slot_free   (err_slot_free),
      .timeout_taken   (timeout_taken),
      .read_idx        (read_idx),
      .install_pick    (install_pick),
      .install_pick_idx(install_pick_idx),
      .pick_timeout    (pick_timeout),
      .pick_orphan     (pick_orphan)
  );

  // INSTALL READ STAGE
  // The register file output is captured when the install waits in S0, so a read is never repeated.
  logic        read_held;
  logic        read_orphan;
  trk_fields_t read_hold;
  trk_fields_t read_fields;
  logic        read_poison;
  logic        read_go_err;

  assign read_free     = !read_valid || install_taken;
  assign fields_rd_en  = install_pick;
  assign fields_rd_idx = install_pick_idx;
  assign read_fields   = read_held ? read_hold : rf_rd_fields;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_held  <= 1'b0;
    end else if (install_pick) begin
      read_valid <= 1'b1;
      read_held  <= 1'b0;
    end else if (install_taken) begin
      read_valid <= 1'b0;
      read_held  <= 1'b0;
    end else if (read_valid) begin
      read_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (install_pick) read_idx <= install_pick_idx;
    if (install_pick) read_abort <= abort;
    if (install_pick) read_timeout <= pick_timeout;
    if (install_pick) read_orphan <= pick_orphan;
    if (read_valid && !install_taken && !read_held) read_hold <= rf_rd_fields;
  end

  // INSTALL OUTPUT
  // Poison is only meaningful when data was expected. An abort or a timeout carries GO-Err and
  // logs no GO or poison error, because the GO state and poison flag of the tracker may never
  // have been written.
  go_state_e read_go_state;
  logic      read_no_state;

  assign read_no_state = read_abort || read_timeout;
  assign read_go_state = read_no_state ? GO_ERR : go_state_q[read_idx];
  assign read_poison = poison_q[read_idx] && !no_data_q[read_idx] && !read_no_state;
  assign read_go_err = (go_state_q[read_idx] == GO_ERR) && !read_no_state;
  assign read_has_err = read_go_err || read_poison || read_timeout;

  assign install = '{
          rd_trk: read_idx,
          line: read_fields.line,
          way: read_fields.way,
          go_state: read_go_state,
          poison: read_poison,
          orphan: read_orphan,
          timeout: read_timeout,
          aborted: read_abort,
          no_allocate: read_fields.no_allocate,
          kind: read_fields.kind,
          full: read_fields.full,
          port: read_fields.port,
          rob_slot: read_fields.rob_slot,
          wbuf_idx: read_fields.wbuf_idx,
          burst: read_fields.burst
      };

  // An install that carries an error waits until the error slot is free, so no event is lost.
  assign install_valid = read_valid && (!read_has_err || !err_valid);
  assign install_taken = install_valid && install_ready;

  // ERROR SLOT
  // A timeout install carries neither a GO nor poison, so TIMEOUT is pending alone.
  logic       err_go_pending;
  logic       err_poison_pending;
  logic       err_timeout_pending;
  err_class_e err_class;
  cqid_t      err_cqid;
  line_addr_t err_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_go_pending      <= 1'b0;
      err_poison_pending  <= 1'b0;
      err_timeout_pending <= 1'b0;
    end else if (install_taken && read_has_err) begin
      err_go_pending      <= read_go_err;
      err_poison_pending  <= read_poison;
      err_timeout_pending <= read_timeout;
    end else if (err_taken) begin
      if (err_go_pending) begin
        err_go_pending <= 1'b0;
      end else if (err_poison_pending) begin
        err_poison_pending <= 1'b0;
      end else begin
        err_timeout_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install_taken && read_has_err) begin
      err_cqid <= rd_cqid(bank_t'(Bank), read_idx);
      err_line <= read_fields.line;
    end
  end

  always_comb begin
    if (err_go_pending) begin
      err_class = ERR_GO_ERR;
    end else if (err_poison_pending) begin
      err_class = ERR_POISON_RECEIVED;
    end else begin
      err_class = ERR_TIMEOUT;
    end
  end

  assign err_valid = err_go_pending || err_poison_pending || err_timeout_pending;
  assign err = '{err_class: err_class, tag: err_cqid, line: err_line};

  // FILL BUFFER
  iny_mshr_fill u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_valid   (data_valid),
      .data_idx     (data_idx),
      .data         (data),
      .fill_rd_valid(fill_rd_valid),
      .fill_rd_idx  (fill_rd_idx),
      .fill_rd_data (fill_rd_data)
  );

endmodule
