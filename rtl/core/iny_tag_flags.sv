// Flags of the trackers an op matched: read in S2, corrected in S3 with the changes of the edge in between.
module iny_tag_flags
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S2 matches and the write trackers that S3 allocated for the line this cycle or the cycle before
    input rd_trk_t     rt_match_idx,
    input wr_trk_t     wt_match_idx,
    input logic        wt_new_now,
    input logic        wt_new_last,
    input d2h_req_op_e wt_alloc_opcode,

    // tracker flags and their registered changes
    input logic       [RdTrkPerBank-1:0] rt_busy,
    input logic       [RdTrkPerBank-1:0] rt_go_received,
    input logic       [RdTrkPerBank-1:0] rt_orphaned,
    input logic       [RdTrkPerBank-1:0] rt_at_limit,
    input logic       [RdTrkPerBank-1:0] rt_data_done,
    input rt_change_t                    rt_change,
    input logic       [    NumWrTrk-1:0] wt_busy,
    input logic       [    NumWrTrk-1:0] wt_is_evict,
    input logic       [    NumWrTrk-1:0] wt_is_dirty,
    input logic       [    NumWrTrk-1:0] wt_req_issued,
    input logic       [    NumWrTrk-1:0] wt_pull_committed,
    input logic       [    NumWrTrk-1:0] wt_data_left,
    input logic       [    NumWrTrk-1:0] wt_orphaned,
    input wt_change_t                    wt_change,
    input logic       [   NumClfTrk-1:0] clf_retiring,
    input logic       [   NumClfTrk-1:0] clf_orphaned,

    // data taken by this bank's S3 snoop
    input logic    wt_snoop_valid,
    input logic    wt_snoop_take_data,
    input wr_trk_t wt_snoop_idx,

    /* verilator lint_off UNUSEDSIGNAL */
    input lookup_t s3,
    /* verilator lint_on UNUSEDSIGNAL */

    // S3 matches with the trackers that retire now dropped, and the flags they decide on
    output logic      wt_match,
    output logic      wt_dropped,
    output logic      clf_match,
    output logic      clf_dropped,
    output rt_flags_t rt_flags,
    output wt_flags_t wt_flags,
    output logic      clf_orphaned_now
);

  typedef struct packed {
    rt_flags_t flags;
    logic      at_limit;
    logic      data_done;
  } rt_read_t;

  // A write tracker that S3 allocated in the window holds its allocation values in S3.
  function automatic wt_flags_t new_wt_flags(d2h_req_op_e opcode);
    wt_flags_t flags;
    flags = '0;
    flags.busy = 1'b1;
    flags.is_evict = evict_opcode(opcode);
    flags.is_dirty = (opcode == D2H_DIRTY_EVICT);
    return flags;
  endfunction

  // S2 READ
  // The read takes the registered matches, never the S3 forward, to keep the decision out of the selects.
  rt_read_t    rt_read;
  wt_flags_t   wt_read;
  d2h_req_op_e wt_alloc_opcode_last;

  always_ff @(posedge clk) begin
    rt_read.flags.busy        <= rt_busy[rt_match_idx];
    rt_read.flags.go_received <= rt_go_received[rt_match_idx];
    rt_read.flags.orphaned    <= rt_orphaned[rt_match_idx];
    rt_read.at_limit          <= rt_at_limit[rt_match_idx];
    rt_read.data_done         <= rt_data_done[rt_match_idx];
  end

  always_ff @(posedge clk) begin
    wt_alloc_opcode_last <= wt_alloc_opcode;
    if (wt_new_now) begin
      wt_read <= new_wt_flags(wt_alloc_opcode);
    end else if (wt_new_last) begin
      wt_read <= new_wt_flags(wt_alloc_opcode_last);
    end else begin
      wt_read <= '{
          busy: wt_busy[wt_match_idx],
          is_evict: wt_is_evict[wt_match_idx],
          is_dirty: wt_is_dirty[wt_match_idx],
          req_issued: wt_req_issued[wt_match_idx],
          pull_committed: wt_pull_committed[wt_match_idx],
          data_left: wt_data_left[wt_match_idx],
          orphaned: wt_orphaned[wt_match_idx]
      };
    end
  end

  // DATA TAKEN IN S3
  logic    taken_valid;
  wr_trk_t taken_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
    end else begin
      taken_valid <= wt_snoop_valid && wt_snoop_take_data;
    end
  end

  always_ff @(posedge clk) begin
    taken_idx <= wt_snoop_idx;
  end

  // S3 CORRECTION
  // Each change sets one flag of one tracker, and changes of one edge only add to each other.
  logic rt_go_now;
  logic rt_data_now;

  assign rt_go_now = (rt_change.go_valid[0] && rt_change.go_idx[0] == s3.rt_idx) ||
      (rt_change.go_valid[1] && rt_change.go_idx[1] == s3.rt_idx);
  assign rt_data_now = rt_change.data_valid && rt_change.data_idx == s3.rt_idx;

  always_comb begin
    rt_flags = rt_read.flags;
    rt_flags.go_received = rt_read.flags.go_received || rt_go_now;
    rt_flags.orphaned = rt_read.flags.orphaned || rt_times_out(rt_change.tick, rt_change.link_abort, rt_read.at_limit,
                                                               rt_flags.go_received, rt_read.data_done || rt_data_now);
  end

  always_comb begin
    wt_flags = wt_read;
    wt_flags.req_issued = wt_read.req_issued || (wt_change.issue_valid && wt_change.issue_idx == s3.wt_idx);
    wt_flags.pull_committed = wt_read.pull_committed || (wt_change.commit_valid && wt_change.commit_idx == s3.wt_idx);
    wt_flags.data_left = wt_read.data_left || (taken_valid && taken_idx == s3.wt_idx);
    wt_flags.orphaned = wt_read.orphaned || (wt_change.orphan_valid && wt_change.orphan_idx == s3.wt_idx);
  end

  // TRACKERS RETIRING IN S3
  // The CLFlush flags stay a live read of four trackers.
  logic wt_retiring_now;
  logic clf_retiring_now;

  assign wt_retiring_now = (wt_change.retire_valid[0] && wt_change.retire_idx[0] == s3.wt_idx) ||
      (wt_change.retire_valid[1] && wt_change.retire_idx[1] == s3.wt_idx);
  assign clf_retiring_now = clf_retiring[s3.clf_idx];
  assign clf_orphaned_now = clf_orphaned[s3.clf_idx];

  assign wt_match = s3.wt_match && !wt_retiring_now;
  assign wt_dropped = s3.wt_dropped || (s3.wt_match && wt_retiring_now);
  assign clf_match = s3.clf_match && !clf_retiring_now;
  assign clf_dropped = s3.clf_dropped || (s3.clf_match && clf_retiring_now);

endmodule
