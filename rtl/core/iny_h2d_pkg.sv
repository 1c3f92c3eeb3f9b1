// CQID decode shared by the H2D Rsp and Data checks.
package iny_h2d_pkg;
  import iny_pkg::*;

  localparam int unsigned RdFlatW = $clog2(NumRdTrk);
  localparam int unsigned RdGenW = 2;  // allocation generation per read tracker

  typedef logic [RdFlatW-1:0] rd_flat_t;
  typedef logic [RdGenW-1:0] rd_gen_t;

  typedef enum logic [2:0] {
    DEST_NONE,
    DEST_RD,
    DEST_WR,
    DEST_CLF,
    DEST_CACHE_FLUSHED
  } dest_e;

  function automatic dest_e dest_of(cqid_t cqid);
    if ((cqid < cqid_t'(CqidWrBase)) && ({2'b00, cqid[5:0]} < 8'(RdTrkPerBank))) return DEST_RD;
    if ((cqid >= cqid_t'(CqidWrBase)) && (cqid < cqid_t'(CqidWrBase + NumWrCqid))) return DEST_WR;
    if ((cqid >= cqid_t'(CqidClfBase)) && (cqid < cqid_t'(CqidClfBase + NumClfTrk))) return DEST_CLF;
    if (cqid == cqid_t'(CqidCacheFlushed)) return DEST_CACHE_FLUSHED;
    return DEST_NONE;
  endfunction

  function automatic rd_flat_t rd_flat_of(bank_t bank, rd_trk_t idx);
    return rd_flat_t'(bank * RdTrkPerBank) + rd_flat_t'(idx);
  endfunction

endpackage
