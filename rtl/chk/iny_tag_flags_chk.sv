// Assertions on the tracker flags that each bank's S3 decides on.
module iny_tag_flags_chk
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // S3 of every bank: matches and the flags read in S2 and corrected
    input logic      [NumBanks-1:0] s3_valid,
    input logic      [NumBanks-1:0] rt_match,
    input rd_trk_t   [NumBanks-1:0] rt_idx,
    input logic      [NumBanks-1:0] wt_match,
    input wr_trk_t   [NumBanks-1:0] wt_idx,
    input logic      [NumBanks-1:0] clf_match,
    input clf_trk_t  [NumBanks-1:0] clf_idx,
    input rt_flags_t [NumBanks-1:0] rt_flags,
    input wt_flags_t [NumBanks-1:0] wt_flags,
    input logic      [NumBanks-1:0] wt_retiring_s3,
    input logic      [NumBanks-1:0] clf_orphaned_s3,
    input logic      [NumBanks-1:0] clf_retiring_s3,

    // flags of the trackers themselves
    input logic [ NumRdTrk-1:0] rt_busy,
    input logic [ NumRdTrk-1:0] rt_go_received,
    input logic [ NumRdTrk-1:0] rt_orphaned,
    input logic [ NumWrTrk-1:0] wt_busy,
    input logic [ NumWrTrk-1:0] wt_is_evict,
    input logic [ NumWrTrk-1:0] wt_is_dirty,
    input logic [ NumWrTrk-1:0] wt_req_issued,
    input logic [ NumWrTrk-1:0] wt_pull_committed,
    input logic [ NumWrTrk-1:0] wt_data_left,
    input logic [ NumWrTrk-1:0] wt_orphaned,
    input logic [ NumWrTrk-1:0] wt_retiring,
    input logic [NumClfTrk-1:0] clf_orphaned,
    input logic [NumClfTrk-1:0] clf_retiring
);

  // FLAGS OF THE MATCHED TRACKERS
  // Whatever changed between the S2 read and S3, the op decides on the values the trackers hold in S3.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic [$clog2(NumRdTrk)-1:0] rt_trk;
    rt_flags_t rt_live;
    wt_flags_t wt_live;

    assign rt_trk = $clog2(NumRdTrk)'(b * RdTrkPerBank) + $clog2(NumRdTrk)'(rt_idx[b]);
    assign rt_live = '{busy: rt_busy[rt_trk], go_received: rt_go_received[rt_trk], orphaned: rt_orphaned[rt_trk]};
    assign wt_live = '{
            busy: wt_busy[wt_idx[b]],
            is_evict: wt_is_evict[wt_idx[b]],
            is_dirty: wt_is_dirty[wt_idx[b]],
            req_issued: wt_req_issued[wt_idx[b]],
            pull_committed: wt_pull_committed[wt_idx[b]],
            data_left: wt_data_left[wt_idx[b]],
            orphaned: wt_orphaned[wt_idx[b]]
        };

    a_rt_flags_exact :
    assert property (@(posedge clk) disable iff (!rst_n) s3_valid[b] && rt_match[b] |-> rt_flags[b] == rt_live);

    a_wt_flags_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        s3_valid[b] && wt_match[b] |-> wt_flags[b] == wt_live && wt_retiring_s3[b] == wt_retiring[wt_idx[b]]);

    a_clf_flags_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        s3_valid[b] && clf_match[b] |->
        clf_orphaned_s3[b] == clf_orphaned[clf_idx[b]] && clf_retiring_s3[b] == clf_retiring[clf_idx[b]]);
  end

endmodule

bind iny_dcoh iny_tag_flags_chk u_tag_flags_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s3_valid({
      u_tag.g_bank[3].u_bank.s3_valid,
      u_tag.g_bank[2].u_bank.s3_valid,
      u_tag.g_bank[1].u_bank.s3_valid,
      u_tag.g_bank[0].u_bank.s3_valid
    }),
    .rt_match({
      u_tag.g_bank[3].u_bank.s3.rt_match,
      u_tag.g_bank[2].u_bank.s3.rt_match,
      u_tag.g_bank[1].u_bank.s3.rt_match,
      u_tag.g_bank[0].u_bank.s3.rt_match
    }),
    .rt_idx({
      u_tag.g_bank[3].u_bank.s3.rt_idx,
      u_tag.g_bank[2].u_bank.s3.rt_idx,
      u_tag.g_bank[1].u_bank.s3.rt_idx,
      u_tag.g_bank[0].u_bank.s3.rt_idx
    }),
    .wt_match({
      u_tag.g_bank[3].u_bank.s3.wt_match,
      u_tag.g_bank[2].u_bank.s3.wt_match,
      u_tag.g_bank[1].u_bank.s3.wt_match,
      u_tag.g_bank[0].u_bank.s3.wt_match
    }),
    .wt_idx({
      u_tag.g_bank[3].u_bank.s3.wt_idx,
      u_tag.g_bank[2].u_bank.s3.wt_idx,
      u_tag.g_bank[1].u_bank.s3.wt_idx,
      u_tag.g_bank[0].u_bank.s3.wt_idx
    }),
    .clf_match({
      u_tag.g_bank[3].u_bank.s3.clf_match,
      u_tag.g_bank[2].u_bank.s3.clf_match,
      u_tag.g_bank[1].u_bank.s3.clf_match,
      u_tag.g_bank[0].u_bank.s3.clf_match
    }),
    .clf_idx({
      u_tag.g_bank[3].u_bank.s3.clf_idx,
      u_tag.g_bank[2].u_bank.s3.clf_idx,
      u_tag.g_bank[1].u_bank.s3.clf_idx,
      u_tag.g_bank[0].u_bank.s3.clf_idx
    }),
    .rt_flags({
      u_tag.g_bank[3].u_bank.rt_flags,
      u_tag.g_bank[2].u_bank.rt_flags,
      u_tag.g_bank[1].u_bank.rt_flags,
      u_tag.g_bank[0].u_bank.rt_flags
    }),
    .wt_flags({
      u_tag.g_bank[3].u_bank.wt_flags,
      u_tag.g_bank[2].u_bank.wt_flags,
      u_tag.g_bank[1].u_bank.wt_flags,
      u_tag.g_bank[0].u_bank.wt_flags
    }),
    .wt_retiring_s3({
      u_tag.g_bank[3].u_bank.u_flags.wt_retiring_now,
      u_tag.g_bank[2].u_bank.u_flags.wt_retiring_now,
      u_tag.g_bank[1].u_bank.u_flags.wt_retiring_now,
      u_tag.g_bank[0].u_bank.u_flags.wt_retiring_now
    }),
    .clf_orphaned_s3({
      u_tag.g_bank[3].u_bank.clf_orphaned_s3,
      u_tag.g_bank[2].u_bank.clf_orphaned_s3,
      u_tag.g_bank[1].u_bank.clf_orphaned_s3,
      u_tag.g_bank[0].u_bank.clf_orphaned_s3
    }),
    .clf_retiring_s3({
      u_tag.g_bank[3].u_bank.u_flags.clf_retiring_now,
      u_tag.g_bank[2].u_bank.u_flags.clf_retiring_now,
      u_tag.g_bank[1].u_bank.u_flags.clf_retiring_now,
      u_tag.g_bank[0].u_bank.u_flags.clf_retiring_now
    }),
    .rt_busy(u_mshr.bank_busy),
    .rt_go_received(u_mshr.bank_go_received),
    .rt_orphaned(u_mshr.bank_orphaned),
    .wt_busy(u_wb.busy),
    .wt_is_evict(u_wb.is_evict),
    .wt_is_dirty(u_wb.is_dirty),
    .wt_req_issued(u_wb.req_issued),
    .wt_pull_committed(u_wb.pull_committed),
    .wt_data_left(u_wb.data_left),
    .wt_orphaned(u_wb.orphaned),
    .wt_retiring(u_wb.retire),
    .clf_orphaned(u_maint.u_clflush.orphaned),
    .clf_retiring(u_maint.u_clflush.retiring)
);
