// S0 of one tag bank: admission, data-queue credits, the set-hazard stall and the choice of one op per cycle.
module iny_tag_arb
  import iny_pkg::*;
  import iny_tag_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sources
    input  logic      [NumOpLanes-1:0] port_valid,
    input  line_op_t                   port_op         [NumOpLanes],
    output logic      [NumOpLanes-1:0] port_ready,
    input  logic                       install_valid,
    input  install_t                   install,
    output logic                       install_ready,
    input  logic                       snoop_valid,
    input  snoop_op_t                  snoop,
    output logic                       snoop_ready,
    input  logic                       snoop_next_valid,
    input  logic                       snoop_next_half,
    input  logic                       maint_valid,
    input  maint_op_t                  maint,
    output logic                       maint_ready,
    input  logic                       sweep_redo_valid,
    input  set_t                       sweep_redo_set,
    output logic                       sweep_redo_take,
    input  logic                       sweep_room,
    input  logic                       pick_valid,
    input  logic                       pick_snoop,
    input  bank_op_t                   pick_op,
    output logic                       pick_take,
    input  logic                       snoop_waiting,                 // a woken snoop is ready in the replay buffer

    // pipeline state
    input logic     s1_valid,
    input logic     s2_valid,
    input logic     s3_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the source, kind, set and replay flag of an op in flight matter here.
    input bank_op_t s1_op,
    input bank_op_t s2_op,
    input bank_op_t s3_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     w_tag_write,       // the write stage writes a tag row
    input logic     w_tag_half,
    input logic     s3_tag_may_write,  // the op in S3 may write one
    input logic     dop_valid,
    input logic     dop_credit,

    // replay occupancy and control
    input entry_count_t free_count,
    input logic         alloc_enable,
    input logic         flush_hold,
    input logic         link_active,

    // held write entry and weak slot
    input  logic    write_entry_valid,
    input  wr_trk_t write_entry_idx,
    input  logic    weak_slot_valid,
    output logic    claim_write,
    output logic    claim_slot,
    output logic    weak_head,          // a weak write waits at a lane head
    output logic    write_head,         // a write that needs an entry waits at a lane head
    output logic    credit_main,
    output logic    credit_snoop,
    output logic    tag_block,
    output logic    tag_block_half,

    // S0 op
    output logic     s0_valid,
    output bank_op_t s0_op,
    output logic     s0_reads_tags
);

  credit_t credits;
  logic [1:0] new_axi_inflight;
  logic [1:0] new_snoop_inflight;
  logic axi_room;
  logic snoop_room;

  logic install_ok;
  logic install_due;
  logic install_starved;
  snoop_run_t snoops_passed;
  woken_wait_t woken_waited;
  logic woken_due;
  logic install_first;
  logic snoop_ok;
  logic replay_snoop_ok;
  logic snoop_slot_ok;
  logic redo_ok;
  logic maint_ok;
  logic [NumOpLanes-1:0] port_ok;
  logic [NumOpLanes-1:0] port_grant;
  logic [NumOpLanes-1:0] port_weak;
  logic [NumOpLanes-1:0] port_entry;
  logic claim_ok;
  logic weak_claim_ok;

  logic take_snoop_slot;
  logic take_replay_snoop;
  logic take_snoop;
  logic take_install;
  logic take_replay;
  logic take_redo;
  logic take_maint;
  logic take_port;
  logic s0_takes_credit;
  logic s3_takes_credit;
  bank_op_t port_pick_op;
  bank_op_t install_op;
  bank_op_t snoop_op;
  bank_op_t maint_bank_op;

  function automatic logic set_busy(set_t set);
    return (s1_valid && s1_op.set == set) || (s2_valid && s2_op.set == set) || (s3_valid && s3_op.set == set);
  endfunction

  function automatic logic new_op(logic stage_valid, logic replay, op_src_e op_src, op_src_e src);
    return stage_valid && !replay && (op_src == src);
  endfunction

  // The tag row write of the write stage blocks only S0 reads of its own tag half.
  assign tag_block = w_tag_write;
  assign tag_block_half = w_tag_half;

  function automatic logic tag_half_busy(logic parity);
    return tag_block && (parity == tag_block_half);
  endfunction

  // A tag write blocks its half one cycle, in the write stage, four cycles after its op entered S0. Ops that entered
  // in the four cycles before a snoop arrives could hold it for four cycles, so no AXI op enters the half of a snoop
  // due next cycle while every op in S1 to S3 may write that half, and no port op the half of a snoop that waits. The
  // ops already in flight then hold the snoop for at most three cycles.
  function automatic logic may_write_tag(logic stage_valid, op_src_e src, lop_kind_e kind, logic half, logic parity);
    return stage_valid && (src == SRC_PORT) && (kind == LOP_READ || kind == LOP_WR_OWN) && (half == parity);
  endfunction

  logic snoop_due;
  logic replay_hold;

  assign snoop_due = snoop_next_valid &&
      may_write_tag(s1_valid, s1_op.src, s1_op.kind, s1_op.set[0], snoop_next_half) &&
      may_write_tag(s2_valid, s2_op.src, s2_op.kind, s2_op.set[0], snoop_next_half) &&
      s3_tag_may_write && (s3_op.set[0] == snoop_next_half);

  function automatic logic snoop_half_due(logic parity);
    return (snoop_due && (parity == snoop_next_half)) || (snoop_valid && (parity == snoop.line[BankW]));
  endfunction

  // Replays are held in both halves, which keeps the late replay pick out of this check. They are not held while a
  // snoop waits, because the snoop may wait for the replay entries that they free.
  assign replay_hold = snoop_due;

  // ADMISSION
  always_comb begin
    new_axi_inflight = 2'(new_op(s1_valid, s1_op.replay, s1_op.src, SRC_PORT)) + 2'(
        new_op(s2_valid, s2_op.replay, s2_op.src, SRC_PORT)) + 2'(new_op(s3_valid, s3_op.replay, s3_op.src, SRC_PORT));
    new_snoop_inflight = 2'(new_op(s1_valid, s1_op.replay, s1_op.src, SRC_SNOOP)) +
        2'(new_op(s2_valid, s2_op.replay, s2_op.src, SRC_SNOOP)) +
        2'(new_op(s3_valid, s3_op.replay, s3_op.src, SRC_SNOOP));
  end

  // Every new op in S1..S3 may need a replay entry, and snoops keep a reserve of their own.
  assign snoop_room = free_count > entry_count_t'(new_axi_inflight) + entry_count_t'(new_snoop_inflight);
  assign axi_room = free_count > entry_count_t'(new_axi_inflight) + entry_count_t'(new_snoop_inflight) +
      entry_count_t'(SnoopParkReserve);

  assign credit_main = credits > credit_t'(DataQueueSnoopReserve);
  assign credit_snoop = credits != '0;

  // CANDIDATES
  // Ops of a set in S1 to S3 no longer hold S0. S1 and S2 take the rows and tracker changes of older ops.
  assign install_ok = install_valid && credit_main;
  // A snoop lets the install of its own line go first. Taken ahead of it, the snoop would only park on the
  // install and pay an install pass and a replay pass on top.
  assign install_first = install_valid && (install.line == snoop.line);
  assign snoop_ok = snoop_valid && !install_first && !tag_half_busy(snoop.line[BankW]) && credit_snoop && snoop_room;
  // The replay unit has already checked the hazard, the tag half and the credit of its pick.
  assign replay_snoop_ok = pick_valid && pick_snoop;
  assign snoop_slot_ok = replay_snoop_ok || snoop_ok;

  // Sweep sets that still hold M lines go before new maintenance ops. Maintenance ops keep the set-hazard stall.
  assign redo_ok = sweep_redo_valid && !set_busy(sweep_redo_set) && !tag_half_busy(sweep_redo_set[0]);

  // Flush ops may push a victim, so they need what a port op needs. Every maintenance op reads the tags.
  assign maint_ok = maint_valid && !set_busy(
      maint.set
  ) && !tag_half_busy(
      maint.set[0]
  ) && (maint.kind == MOP_INVALIDATE ? sweep_room : credit_main);

  // A write that needs its own write tracker goes only with the bank's write entry, and a weak one also with the
  // weak slot. Otherwise it waits at its lane head and never replays for them. Ops that will fail claim nothing.
  assign claim_ok = write_entry_valid;
  assign weak_claim_ok = write_entry_valid && weak_slot_valid;

  for (genvar p = 0; p < NumOpLanes; p++) begin : g_port_ok
    logic port_parity;
    logic needs_entry;
    logic entry_ok;
    assign port_parity = port_op[p].line[BankW];
    assign needs_entry = link_active && !port_op[p].inactive && uncached_write(port_op[p].kind, alloc_enable);
    assign entry_ok = !needs_entry || ((port_op[p].kind == LOP_WR_WEAK) ? weak_claim_ok : claim_ok);
    assign port_weak[p] = port_valid[p] && (port_op[p].kind == LOP_WR_WEAK) && !port_op[p].inactive;
    assign port_entry[p] = port_valid[p] && needs_entry;
    assign port_ok[p] = port_valid[p] && !tag_half_busy(
        port_parity
    ) && !snoop_half_due(
        port_parity
    ) && credit_main && axi_room && !flush_hold && entry_ok;
  end


  // CHOICE
  // Snoops go ahead of installs, and both ahead of everything else. A new snoop goes ahead of a woken one until
  // WokenSnoopWait new snoops have passed a ready woken one. An install goes first when the new snoop in turn
  // waits for its line, or when it has let InstallSnoopMax snoops pass.
  assign woken_due = replay_snoop_ok && (woken_waited == woken_wait_t'(WokenSnoopWait));
  assign install_starved = (snoops_passed == snoop_run_t'(InstallSnoopMax));
  assign install_due = install_ok && ((install_first && !woken_due) || install_starved);
  assign take_snoop_slot = snoop_slot_ok && !install_due;
  assign take_snoop = take_snoop_slot && snoop_ok && !woken_due;
  assign take_replay_snoop = take_snoop_slot && !take_snoop;
  assign take_install = install_ok && !take_snoop_slot;
  assign take_replay = !take_snoop_slot && !take_install && pick_valid && !pick_snoop && !replay_hold;
  assign take_redo = !take_snoop_slot && !take_install && !take_replay && redo_ok;
  assign take_maint = !take_snoop_slot && !take_install && !take_replay && !take_redo && maint_ok;
  assign take_port = !take_snoop_slot && !take_install && !take_replay && !take_redo && !take_maint && (port_ok != '0);

  // WOKEN SNOOP TURN
  // Only cycles that take a new snoop past a ready woken one count, so stalls of the bank give no turn and a burst
  // of new snoops lets one woken snoop in after every WokenSnoopWait of them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      woken_waited <= '0;
    end else if (take_replay_snoop || !snoop_waiting) begin
      woken_waited <= '0;
    end else if (take_snoop && woken_waited != woken_wait_t'(WokenSnoopWait)) begin
      woken_waited <= woken_waited + 1'b1;
    end
  end

  // INSTALL STARVATION COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snoops_passed <= '0;
    end else if (take_install || !install_valid) begin
      snoops_passed <= '0;
    end else if (take_snoop_slot && !install_starved) begin
      snoops_passed <= snoops_passed + 1'b1;
    end
  end

  iny_rr_arb #(
      .Width(NumOpLanes)
  ) u_port_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(port_ok),
      .advance(take_port),
      .grant  (port_grant)
  );

  assign port_ready = take_port ? port_grant : '0;
  // The weak write taken now no longer waits, so it raises no want for the next cycle.
  assign weak_head = ((port_weak & ~port_ready) != '0);
  assign write_head = ((port_entry & ~port_ready) != '0);
  assign install_ready = take_install;
  assign snoop_ready = take_snoop;
  assign maint_ready = take_maint;
  assign sweep_redo_take = take_redo;
  assign pick_take = take_replay || take_replay_snoop;

  // OP CONSTRUCTION
  always_comb begin
    port_pick_op = '0;
    port_pick_op.src = SRC_PORT;
    for (int p = 0; p < NumOpLanes; p++) begin
      if (port_grant[p]) begin
        port_pick_op.kind = port_op[p].kind;
        port_pick_op.line = port_op[p].line;
        port_pick_op.full = port_op[p].full;
        port_pick_op.port = port_op[p].port;
        port_pick_op.rob_slot = port_op[p].rob_slot;
        port_pick_op.wbuf_idx = port_op[p].wbuf_idx;
        port_pick_op.burst = port_op[p].burst;
        port_pick_op.inactive = port_op[p].inactive;
      end
    end
    port_pick_op.set = set_of(port_pick_op.line);
  end

  always_comb begin
    install_op = '0;
    install_op.src = SRC_INSTALL;
    install_op.kind = install.kind;
    install_op.line = install.line;
    install_op.set = set_of(install.line);
    install_op.full = install.full;
    install_op.port = install.port;
    install_op.rob_slot = install.rob_slot;
    install_op.wbuf_idx = install.wbuf_idx;
    install_op.burst = install.burst;
    install_op.rd_trk = install.rd_trk;
    install_op.way = install.way;
    install_op.go_state = install.go_state;
    install_op.poison = install.poison;
    install_op.orphan = install.orphan;
    install_op.timeout = install.timeout;
    install_op.aborted = install.aborted;
    install_op.no_allocate = install.no_allocate;

    snoop_op = '0;
    snoop_op.src = SRC_SNOOP;
    snoop_op.line = snoop.line;
    snoop_op.set = set_of(snoop.line);
    snoop_op.snp_trk = snoop.snp_trk;
    snoop_op.snp_opcode = snoop.opcode;
    snoop_op.snp_uqid = snoop.uqid;

    maint_bank_op = '0;
    maint_bank_op.src = SRC_MAINT;
    maint_bank_op.set = take_redo ? sweep_redo_set : maint.set;
    maint_bank_op.mop = take_redo ? MOP_INVALIDATE : maint.kind;
  end

  // The claim rides with the op to S3, which allocates with it or gives it back. ALLOC_EN may change before S3.
  always_comb begin
    s0_op = port_pick_op;
    if (take_snoop) s0_op = snoop_op;
    else if (take_replay_snoop || take_replay) s0_op = pick_op;
    else if (take_install) s0_op = install_op;
    else if (take_redo || take_maint) s0_op = maint_bank_op;
    s0_op.claim = (take_port || take_replay) && link_active && !s0_op.inactive &&
        uncached_write(s0_op.kind, alloc_enable);
    s0_op.claim_idx = write_entry_idx;
    s0_op.claim_weak = s0_op.claim && (s0_op.kind == LOP_WR_WEAK);
  end

  assign claim_write = s0_op.claim;
  assign claim_slot = s0_op.claim_weak;

  assign s0_valid = take_snoop_slot || take_install || take_replay || take_redo || take_maint || take_port;
  assign s0_reads_tags = s0_valid && !take_install;
  assign s0_takes_credit = s0_valid && !(take_redo || (take_maint && maint.kind == MOP_INVALIDATE));

  // DATA-QUEUE CREDITS
  // A credit taken in S0 and not used by S3 comes back the cycle the op leaves S3.
  assign s3_takes_credit = s3_valid && !(s3_op.src == SRC_MAINT && s3_op.mop == MOP_INVALIDATE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= credit_t'(DataQueueDepth);
    end else begin
      credits <= credits - credit_t'(s0_takes_credit) + credit_t'(dop_credit) +
          credit_t'(s3_takes_credit && !dop_valid);
    end
  end

endmodule
