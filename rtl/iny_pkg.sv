// Shared sizes, field widths and message types of the coherence agent.
package iny_pkg;

  // BUILD SIZES
`ifdef INY_FORMAL
  localparam int unsigned SetsPerBank = 4;
  localparam int unsigned RdTrkPerBank = 1;
  localparam int unsigned NumWrTrk = 6;
  localparam int unsigned NumWrCqid = 4;
  localparam int unsigned NumSnpTrk = 4;
`elsif INY_CACHE_256K
  localparam int unsigned SetsPerBank = 64;
  localparam int unsigned RdTrkPerBank = 64;
  localparam int unsigned NumWrTrk = 80;  // spare trackers let victims wait for a CQID, not for a tracker
  localparam int unsigned NumWrCqid = 64;
  localparam int unsigned NumSnpTrk = 64;
`else
  localparam int unsigned SetsPerBank = 256;
  localparam int unsigned RdTrkPerBank = 64;
  localparam int unsigned NumWrTrk = 80;  // spare trackers let victims wait for a CQID, not for a tracker
  localparam int unsigned NumWrCqid = 64;
  localparam int unsigned NumSnpTrk = 64;
`endif

  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned NumWays = 16;
  localparam int unsigned NumClfTrk = 4;
  localparam int unsigned NumRdTrk = NumBanks * RdTrkPerBank;
  localparam int unsigned RobDepth = 128;  // read reorder lines per port
  localparam int unsigned WbufDepth = 32;  // write buffer lines per port
  localparam int unsigned WrBurstDepth = 32;  // open write bursts per port
  localparam int unsigned ReplayDepth = 16;  // replay entries per bank
  localparam int unsigned DataQueueDepth = 8;  // data ops per bank
  localparam int unsigned DataQueueSnoopReserve = 2;
  localparam int unsigned H2dRspDepth = 8;
  localparam int unsigned H2dDataDepth = 8;
  localparam int unsigned H2dRspApplyLatency = 2;  // cycles from accept to tracker update
  localparam int unsigned WbufReadLatency = 2;  // cycles from read request to data
  localparam int unsigned FillReadLatency = 2;

  // WIDTHS
  localparam int unsigned AddrW = 52;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffsetW;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineBytes = LineBits / 8;
  localparam int unsigned EccBits = 64;  // eight check bytes per line
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned CqidW = 12;
  localparam int unsigned UqidW = 12;
  localparam int unsigned PortW = $clog2(NumPorts);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned SetW = $clog2(SetsPerBank);
  localparam int unsigned TagW = LineAddrW - BankW - SetW;
  localparam int unsigned RdTrkW = (RdTrkPerBank > 1) ? $clog2(RdTrkPerBank) : 1;
  localparam int unsigned WrTrkW = $clog2(NumWrTrk);
  localparam int unsigned WrCqidW = $clog2(NumWrCqid);
  localparam int unsigned SnpTrkW = $clog2(NumSnpTrk);
  localparam int unsigned ClfTrkW = $clog2(NumClfTrk);
  localparam int unsigned RobW = $clog2(RobDepth);
  localparam int unsigned WbufW = $clog2(WbufDepth);
  localparam int unsigned BurstW = $clog2(WrBurstDepth);
  localparam int unsigned BurstLinesW = 9;  // up to 256 lines, plus one when unaligned
  localparam int unsigned PlruW = NumWays - 1;
  localparam int unsigned HashPairs = 10;  // bank hash folds line bits [19:0]

  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_strb_t;
  typedef logic [AxiIdW-1:0] axi_id_t;
  typedef logic [CqidW-1:0] cqid_t;
  typedef logic [UqidW-1:0] uqid_t;
  typedef logic [PortW-1:0] port_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [RdTrkW-1:0] rd_trk_t;
  typedef logic [WrTrkW-1:0] wr_trk_t;
  typedef logic [NumWrTrk-1:0][LineAddrW-1:0] wr_trk_lines_t;  // line of every write tracker
  typedef logic [WrCqidW-1:0] wr_cqid_t;
  typedef logic [SnpTrkW-1:0] snp_trk_t;
  typedef logic [ClfTrkW-1:0] clf_trk_t;
  typedef logic [RobW-1:0] rob_slot_t;
  typedef logic [WbufW-1:0] wbuf_idx_t;
  typedef logic [BurstW-1:0] burst_t;
  typedef logic [BurstLinesW-1:0] burst_lines_t;
  typedef logic [PlruW-1:0] plru_t;

  // SOURCE LANES OF THE SHARED INTERFACES
  localparam int unsigned ReqSrcWb = NumBanks;  // D2H Req sources: banks 0..3, write trackers, maintenance
  localparam int unsigned ReqSrcMaint = NumBanks + 1;
  localparam int unsigned NumReqSrc = NumBanks + 2;
  localparam int unsigned NumOpLanes = 2 * NumPorts;  // line-op lanes into each bank: read and write per port
  localparam int unsigned CmplSrcWb = NumBanks;  // completions: banks 0..3, two write-tracker lanes, maintenance
  localparam int unsigned CmplSrcMaint = NumBanks + 2;
  localparam int unsigned NumCmplSrc = NumBanks + 3;
  localparam int unsigned ErrSrcData = 0;  // one lane per data bank
  localparam int unsigned ErrSrcH2d = NumBanks;
  localparam int unsigned ErrSrcMshr = NumBanks + 1;
  localparam int unsigned ErrSrcWb = NumBanks + 2;
  localparam int unsigned ErrSrcSnp = NumBanks + 3;  // carries a UQID in its tag
  localparam int unsigned NumErrSrc = NumBanks + 4;

  // CQID MAP
  localparam int unsigned CqidWrBase = 256;
  localparam int unsigned CqidClfBase = 320;
  localparam int unsigned ErrTagNoCqid = 4095;  // TIMEOUT of a write tracker not yet bound to a CQID
  localparam int unsigned CqidCacheFlushed = 324;

  // LINK OPCODES
  typedef enum logic [3:0] {
    D2H_RD_SHARED = 4'd0,
    D2H_RD_ANY = 4'd1,
    D2H_RD_OWN = 4'd2,
    D2H_RD_OWN_NO_DATA = 4'd3,
    D2H_DIRTY_EVICT = 4'd4,
    D2H_CLEAN_EVICT = 4'd5,
    D2H_CLEAN_EVICT_NO_DATA = 4'd6,
    D2H_WR_INV = 4'd7,
    D2H_ITOM_WR = 4'd8,
    D2H_WO_WR_INV = 4'd9,
    D2H_WO_WR_INV_F = 4'd10,
    D2H_CL_FLUSH = 4'd11,
    D2H_CACHE_FLUSHED = 4'd12
  } d2h_req_op_e;

  typedef enum logic [2:0] {
    RSP_I_HIT_I  = 3'd0,
    RSP_V_HIT_V  = 3'd1,
    RSP_I_HIT_SE = 3'd2,
    RSP_S_HIT_SE = 3'd3,
    RSP_S_FWD_M  = 3'd4,
    RSP_I_FWD_M  = 3'd5
  } d2h_rsp_op_e;

  typedef enum logic [1:0] {
    SNP_DATA = 2'd0,
    SNP_INV  = 2'd1,
    SNP_CUR  = 2'd2
  } h2d_req_op_e;

  typedef enum logic [2:0] {
    H2D_GO = 3'd0,
    H2D_WRITE_PULL = 3'd1,
    H2D_GO_WRITE_PULL = 3'd2,
    H2D_GO_WRITE_PULL_DROP = 3'd3,
    H2D_GO_ERR_WRITE_PULL = 3'd4,
    H2D_FAST_GO_WRITE_PULL = 3'd5,
    H2D_EXT_CMP = 3'd6
  } h2d_rsp_op_e;

  typedef enum logic [2:0] {
    GO_I   = 3'd0,
    GO_S   = 3'd1,
    GO_E   = 3'd2,
    GO_M   = 3'd3,
    GO_ERR = 3'd4
  } go_state_e;

  typedef enum logic [2:0] {
    LINE_I = 3'd0,
    LINE_S = 3'd1,
    LINE_E = 3'd2,
    LINE_M = 3'd3,
    LINE_P = 3'd4
  } line_state_e;

  typedef enum logic [1:0] {
    WR_CLASS_OWN = 2'd0,
    WR_CLASS_WEAK = 2'd1,
    WR_CLASS_STRONG = 2'd2,
    WR_CLASS_FLUSH = 2'd3
  } wr_class_e;

  typedef enum logic [1:0] {
    CLEAN_SILENT = 2'd0,
    CLEAN_EVICT_NO_DATA = 2'd1,
    CLEAN_EVICT = 2'd2
  } clean_policy_e;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  // LINE OPERATIONS (port to bank)
  typedef enum logic [2:0] {
    LOP_READ = 3'd0,
    LOP_WR_OWN = 3'd1,
    LOP_WR_WEAK = 3'd2,
    LOP_WR_STRONG = 3'd3,
    LOP_FLUSH = 3'd4
  } lop_kind_e;

  typedef struct packed {
    lop_kind_e kind;
    line_addr_t line;
    logic full;  // every byte strobe of the line set
    port_t port;
    rob_slot_t rob_slot;  // reads
    wbuf_idx_t wbuf_idx;  // writes
    burst_t burst;  // writes
    logic inactive;  // accepted before link activation or stale from a link-down: fail without a D2H message
  } line_op_t;

  // DATA-ARRAY OPERATIONS (bank S3 to data bank)
  typedef enum logic [2:0] {
    DOP_READ_PORT = 3'd0,  // hit data to a reorder slot
    DOP_WRITE_PORT = 3'd1,  // ownership hit, read-modify-write when partial
    DOP_INSTALL = 3'd2,  // fill buffer into the array and the port
    DOP_VICTIM = 3'd3,  // array line into a write-tracker buffer
    DOP_SNOOP = 3'd4,  // array line into a snoop data entry
    DOP_COPY_WRITE = 3'd5,  // port write data into a write-tracker buffer
    DOP_ERROR_PORT = 3'd6,  // SLVERR to a reorder slot, no array access
    DOP_RELEASE = 3'd7  // free a write-buffer line, no array access
  } dop_kind_e;

  typedef struct packed {
    dop_kind_e kind;
    line_addr_t line;  // for the error log
    set_t set;
    way_t way;
    port_t port;
    rob_slot_t rob_slot;
    wbuf_idx_t wbuf_idx;
    logic full;  // no read-modify-write needed
    logic write_array;  // install writes the array
    logic forward;  // install forwards the line to the reorder slot
    logic merge;  // install merges port write data under its strobes
    logic error;  // forward with SLVERR
    logic poison;  // install: fill data arrived poisoned
    rd_trk_t rd_trk;  // fill buffer entry
    wr_trk_t wr_trk;
    snp_trk_t snp_trk;
  } data_op_t;

  // READ TRACKER ALLOCATION AND INSTALL
  typedef struct packed {
    d2h_req_op_e opcode;
    line_addr_t line;
    way_t way;
    lop_kind_e kind;  // LOP_READ or LOP_WR_OWN
    logic full;
    port_t port;
    rob_slot_t rob_slot;
    wbuf_idx_t wbuf_idx;
    burst_t burst;
    logic no_allocate;  // read sent without a way, the install only forwards
  } rd_alloc_t;

  typedef struct packed {
    rd_trk_t rd_trk;
    line_addr_t line;
    way_t way;
    go_state_e go_state;
    logic poison;
    logic orphan;  // timed out: install, answer nothing
    logic timeout;  // answer the AXI operation with SLVERR now and keep the tracker
    logic aborted;  // link down: free the way, answer with an error
    logic no_allocate;
    lop_kind_e kind;
    logic full;
    port_t port;
    rob_slot_t rob_slot;
    wbuf_idx_t wbuf_idx;
    burst_t burst;
  } install_t;

  // WRITE TRACKER ALLOCATION
  typedef struct packed {
    d2h_req_op_e opcode;
    line_addr_t line;
    logic victim;  // data comes from the array, else from the port write buffer
    logic has_data;  // a pull sends data (not CleanEvictNoData)
    logic complete;  // the AXI write completes on this tracker
    logic weak_write;
    port_t port;
    burst_t burst;
  } wr_alloc_t;

  // TRACKER CHANGES SEEN BY THE BANK S3
  // The bank reads a tracker's flags in S2 and corrects them in S3 with what changed on the edge in between,
  // sent registered by the unit that owns the tracker.
  typedef struct packed {
    logic [1:0] go_valid;  // H2D Rsp lanes of the bank
    rd_trk_t [1:0] go_idx;
    logic data_valid;
    rd_trk_t data_idx;
    logic tick;
    logic link_abort;
  } rt_change_t;

  typedef struct packed {
    logic issue_valid;  // request taken by the D2H scheduler
    wr_trk_t issue_idx;
    logic commit_valid;  // pull committed
    wr_trk_t commit_idx;
    logic orphan_valid;
    wr_trk_t orphan_idx;
    logic [1:0] retire_valid;  // retire lanes of the current cycle, lane l for the trackers l modulo 2
    wr_trk_t [1:0] retire_idx;
  } wt_change_t;

  // SNOOP OPERATIONS AND DECISIONS
  typedef struct packed {
    snp_trk_t snp_trk;
    h2d_req_op_e opcode;
    line_addr_t line;
    uqid_t uqid;  // for snoop data sent from a write tracker
  } snoop_op_t;

  typedef enum logic [1:0] {
    SNP_SRC_NONE = 2'd0,
    SNP_SRC_ARRAY = 2'd1,  // data follows from the data array
    SNP_SRC_WRITE_TRACKER = 2'd2  // data follows from a write-tracker buffer
  } snoop_src_e;

  typedef struct packed {
    snp_trk_t snp_trk;
    d2h_rsp_op_e rsp;
    snoop_src_e source;
    logic poison;
    logic waited;  // parked and woken: the waiting class at D2H Rsp
  } snoop_result_t;

  // LINK MESSAGES INSIDE THE BLOCK
  typedef struct packed {
    d2h_req_op_e opcode;
    cqid_t cqid;
    line_addr_t line;
  } d2h_req_t;

  typedef struct packed {
    d2h_rsp_op_e opcode;
    uqid_t uqid;
  } d2h_rsp_t;

  typedef struct packed {
    uqid_t uqid;
    line_data_t data;
    line_strb_t byte_en;
    logic bogus;
    logic poison;
  } d2h_data_t;

  typedef struct packed {
    h2d_rsp_op_e opcode;
    cqid_t cqid;
    go_state_e go_state;
    uqid_t uqid;
  } h2d_rsp_t;

  // COMPLETIONS
  typedef struct packed {
    port_t  port;
    burst_t burst;
    logic   error;
    logic   weak_write;  // releases one weak write of the port's fence count
  } completion_t;

  // MAINTENANCE OPERATIONS
  typedef enum logic [1:0] {
    MOP_INVALIDATE = 2'd0,  // set every way of the set to I
    MOP_FLUSH = 2'd1  // evict every valid way of the set
  } mop_kind_e;

  typedef struct packed {
    mop_kind_e kind;
    set_t set;
  } maint_op_t;

  // ERROR CLASSES
  typedef enum logic [3:0] {
    ERR_ECC_CORRECTED = 4'd0,
    ERR_ECC_UNCORRECTABLE = 4'd1,
    ERR_POISON_RECEIVED = 4'd2,
    ERR_GO_ERR = 4'd3,
    ERR_GO_ERR_WRITE_PULL = 4'd4,
    ERR_ILLEGAL_DROP = 4'd5,
    ERR_PROTOCOL = 4'd6,
    ERR_TIMEOUT = 4'd7,
    ERR_DIRTY_LOST = 4'd8,
    ERR_FLUSH = 4'd9
  } err_class_e;
  localparam int unsigned NumErrClasses = 10;

  typedef struct packed {
    err_class_e err_class;
    logic [CqidW-1:0] tag;  // CQID or UQID
    line_addr_t line;
  } err_event_t;

  // ECC ERROR INJECTION
  localparam int unsigned StoredLineBits = LineBits + LineBits / 8;  // data bits then check bytes
  localparam int unsigned StoredBitW = $clog2(StoredLineBits);

  typedef struct packed {
    logic arm;  // next matching data-array write is corrupted
    logic two_bits;
    logic match_location;
    logic [StoredBitW-1:0] bit_a;
    logic [StoredBitW-1:0] bit_b;
    bank_t bank;
    set_t set;
    way_t way;
  } ecc_inject_t;

  // CONTROL REGISTERS SEEN BY THE UNITS
  typedef struct packed {
    ecc_inject_t ecc_inject;
    logic alloc_enable;
    logic rd_shared;
    clean_policy_e clean_policy;
    logic [7:0] snoop_data_bound;
    logic [23:0] timeout_tick;
    logic [WrTrkW:0] weak_write_cap;
    logic [NumPorts-1:0][(1<<AxiIdW)-1:0] ordered_mask;
  } csr_ctrl_t;

  // ADDRESS HASH
  function automatic bank_t bank_of(line_addr_t line);
    bank_t bank;
    bank = '0;
    for (int pair = 0; pair < HashPairs; pair++) begin
      bank ^= line[pair*BankW+:BankW];
    end
    return bank;
  endfunction

  // Each field function reads only its own bits of the full line address.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(line_addr_t line);
    return line[BankW+:SetW];
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    return line[LineAddrW-1:BankW+SetW];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rebuilds the low pair from the bank because the hash folds it in.
  function automatic line_addr_t line_of(bank_t bank, set_t set, tag_t tag);
    line_addr_t line;
    line = {tag, set, {BankW{1'b0}}};
    line[BankW-1:0] = bank ^ bank_of(line);
    return line;
  endfunction

  function automatic cqid_t rd_cqid(bank_t bank, rd_trk_t rd_trk);
    cqid_t cqid;
    cqid = '0;
    cqid[RdTrkW-1:0] = rd_trk;
    cqid[6+:BankW] = bank;
    return cqid;
  endfunction

  function automatic cqid_t wr_cqid(wr_cqid_t wr_cqid_idx);
    return cqid_t'(CqidWrBase) + cqid_t'(wr_cqid_idx);
  endfunction

  function automatic logic evict_opcode(d2h_req_op_e opcode);
    return (opcode == D2H_DIRTY_EVICT) || (opcode == D2H_CLEAN_EVICT) || (opcode == D2H_CLEAN_EVICT_NO_DATA);
  endfunction

  // A read tracker times out on the tick that finds it at the age limit and still waiting for a GO or its data.
  // The tracker unit and the bank S3 both take the orphaned flag from this.
  function automatic logic rt_times_out(logic tick, logic link_abort, logic at_limit, logic go, logic data_done);
    return tick && !link_abort && at_limit && !(go && data_done);
  endfunction

  // One-hot vector over the read trackers of a bank to the tracker it selects.
  function automatic rd_trk_t rd_trk_of_onehot(logic [RdTrkPerBank-1:0] onehot);
    rd_trk_t idx;
    idx = '0;
    for (int index = 0; index < RdTrkPerBank; index++) begin
      if (onehot[index]) idx |= rd_trk_t'(index);
    end
    return idx;
  endfunction

  // One-hot grant over all AXI IDs to the ID it selects.
  function automatic axi_id_t id_of_grant(logic [(1<<AxiIdW)-1:0] grant);
    axi_id_t id;
    id = '0;
    for (int index = 0; index < (1 << AxiIdW); index++) begin
      if (grant[index]) id |= axi_id_t'(index);
    end
    return id;
  endfunction

endpackage
