  // R1: REPLAY BUFFER FULL
  // Every read tracker of one bank is taken by misses whose GOs are held, and four ports keep sending misses
  // to the bank. Aims at the S0 admission rule: the accepted, undecided ops must reach exactly the entries
  // AXI ops may hold (ReplayDepth less the two kept for parked snoops) and never pass it, the ports must then be held with lineop.ready low for the whole hold, and once the fills
  // are released every op must decide. During the hold a SnpData of a held line whose GO is in must still
  // be accepted, wait, and be answered after the install.
  task automatic test_r1_replay_full();
    int b = int'(seed % NumBanks);
    int extra = 40;
    int run = 0;
    int longest = 0;
    int start;
    int full;
    int changed = 0;
    int first;
    int sid = -1;
    rt_hold = 1'b1;
    for (int i = 0; i < RdTrkPerBank + extra; i++) begin
      void'(push_op(i % NumPorts, LOP_READ, line_of(bank_t'(b), set_t'((i * 37) % SetsPerBank), tag_t'(64 + i)),
                    1'b0, 0));
    end

    start = cycle;
    while ((rt_busy_count(b) < RdTrkPerBank || held_axi[b] < AxiReplayEntries) && cycle - start < 3000) tick(1);
    if (rt_busy_count(b) < RdTrkPerBank)
      err($sformatf("r1: only %0d of %0d read trackers allocated", rt_busy_count(b), RdTrkPerBank));
    if (held_axi[b] != AxiReplayEntries)
      err($sformatf("r1: accepted undecided ops reach %0d, AXI ops may hold %0d replay entries", held_axi[b],
                    AxiReplayEntries));
    full = held_axi[b];

    // hold: nothing decides, nothing more is accepted, ports wait
    for (int k = 0; k < 300; k++) begin
      bit stalled = 1'b0;
      tick(1);
      for (int p = 0; p < NumPorts; p++) if (lineop.valid[p] && !lineop.ready[p]) stalled = 1'b1;
      run = stalled ? run + 1 : 0;
      if (run > longest) longest = run;
      if (held_axi[b] != full && changed < 4) begin
        err($sformatf("r1: %0d ops held during the hold, %0d at its start", held_axi[b], full));
        changed++;
      end

      // a snoop of a line whose GO is in must still find room to wait
      if (k == 50) begin
        first = rt_busy_line(b, ops[0].op.line);
        if (first >= 0) rts[b][first].go_at = cycle + 1;
      end
      if (k == 60) sid = push_snoop(SNP_DATA, ops[0].op.line, 0);
    end
    if (longest < 300) err($sformatf("r1: ports held for only %0d of 300 cycles", longest));
    if (sid >= 0 && snoops[sid].entry < 0) err("r1: snoop not accepted while the replay buffer holds AXI ops");
    if (sid >= 0 && snoops[sid].answered) err("r1: snoop answered before the install of its line");

    // release every fill
    rt_hold = 1'b0;
    for (int i = 0; i < RdTrkPerBank; i++) begin
      if (rts[b][i].busy) begin
        rts[b][i].go_at = cycle + rnd_range(1, 120);
        rts[b][i].data_at = cycle + rnd_range(1, 120);
      end
    end
    wait_quiet(20000, "r1 release");
    if (sid >= 0 && snoops[sid].answered && snoops[sid].rsp != RSP_S_FWD_M && snoops[sid].rsp != RSP_S_HIT_SE)
      err($sformatf("r1: snoop answered %s after the install", snoops[sid].rsp.name()));
  endtask

  // R2: WRITE TRACKER RETIRES IN THE WINDOW
  // Line X has write tracker W, an issued CleanEvict (X not cached). A read or a SnpInv of X enters S0 in
  // cycle h and W retires (retiring pulse, busy low one cycle later) in cycle h + k, the op's S<k>.
  // W is refilled into the empty victim register of another bank at once, and a read miss of that bank whose
  // victim is an M line reaches S3 two cycles after the retire, so W is taken again by its DirtyEvict (in the
  // read's S3 when k = 1). The read must not park on W: it must decide within WrWaitBound cycles of the retire.
  // The snoop must answer RspIHitI with no action on W.
  task automatic test_r2_window(bit snoop_op, int k);
    int b = 1;
    int b2 = 2;
    int set2 = 20;
    line_addr_t x = line_of(bank_t'(b), set_t'(12), tag_t'('h321));
    line_addr_t y = line_of(bank_t'(b2), set_t'(set2), tag_t'('h6f0));
    line_addr_t z = line_of(bank_t'(b2), set_t'(set2), tag_t'('h6f1));
    int w = b2 + 4 * (10 + k) + (snoop_op ? 16 : 0);  // an entry of the second bank's quarter, not held
    int t;
    int xid = -1;
    int sid = -1;
    int yid;
    int zid;
    int retire;
    int done_at;
    line_addr_t lines[$];
    line_state_e states[$];

    // a set of M lines, and its bank's victim register used up by one miss and left empty
    for (int i = 0; i < NumWays; i++) begin
      lines.push_back(line_of(bank_t'(b2), set_t'(set2), tag_t'('h654 + i)));
      states.push_back(LINE_M);
    end
    establish(lines, states);
    wait_quiet(4000, "r2 setup");
    refill_hold_victim[b2] = 1'b1;
    zid = push_op(2, LOP_READ, z, 1'b0, 0);
    wait_decided(zid, 400);
    wait_quiet(4000, "r2 setup miss");
    if (v_reg[b2] >= 0) err("r2: victim register of the second bank still holds an entry");

    preload_wt(w, x, D2H_CLEAN_EVICT, 1'b1, 1'b0);
    wt_prefer = w;
    refill_hold_victim[b2] = 1'b0;
    trigger_wt = w;
    trigger_offset = k;
    t = cycle + 4;
    if (snoop_op) begin
      sid = push_snoop(SNP_INV, x, t);
      trigger_snoop = sid;
    end else begin
      xid = push_op(0, LOP_READ, x, 1'b0, t);
      trigger_id = xid;
    end
    yid = push_op(1, LOP_READ, y, 1'b0, t + k - 1);

    if (snoop_op) wait_answered(sid, 400);
    else wait_decided(xid, 400);
    wait_decided(yid, 400);
    tick(4);
    retire = wts[w].last_retire;
    if (trigger_cycle != t) err($sformatf("r2: schedule missed, X entered S0 at %0d, planned %0d", trigger_cycle, t));
    if (ops[yid].entry != t + k - 1)
      err($sformatf("r2: schedule missed, Y entered S0 at %0d, planned %0d", ops[yid].entry, t + k - 1));
    if (retire != t + k) err($sformatf("r2: W retired at %0d, planned %0d", retire, t + k));
    if (ops[yid].decide_cycle != retire + 2)
      err($sformatf("r2: Y decided at %0d, two cycles after W retired is %0d", ops[yid].decide_cycle, retire + 2));
    done_at = snoop_op ? snoops[sid].answer_cycle : ops[xid].decide_cycle;
    if (done_at >= 0 && done_at - retire > WrWaitBound)
      err($sformatf("r2: X decided at %0d, %0d cycles after W retired (bound %0d)", done_at, done_at - retire,
                    WrWaitBound));
    if (snoop_op && snoops[sid].answered && snoops[sid].rsp != RSP_I_HIT_I)
      err($sformatf("r2: snoop of X answered %s, expected RSP_I_HIT_I", snoops[sid].rsp.name()));
    if (!(wts[w].alloc_cycle == ops[yid].decide_cycle && wts[w].alloc.opcode == D2H_DIRTY_EVICT &&
          set_of(wts[w].alloc.line) == set_t'(set2)))
      err($sformatf("r2: W was not taken by Y's DirtyEvict (allocated at %0d as %s)", wts[w].alloc_cycle,
                    wts[w].alloc.opcode.name()));
    wt_prefer = -1;
  endtask

  // R14: SNOOP OR READ RIGHT BEHIND THE INSTALL OF ITS LINE
  // A read miss of X gets GO-E and its data in one cycle, and a SnpInv or a read of X is pushed so that it
  // reaches S0 from two cycles before to four cycles after the install, one offset per line. The install retires
  // the tracker in S3 while the second op is in S1 or S2, so the release must reach it: the snoop is answered
  // from the installed line and the read hits, and neither parks on the free tracker.
  task automatic test_r14_behind_install(bit snoop_op);
    int b = 2;
    bit seen_next = 1'b0;
    for (int k = 0; k < 8; k++) begin
      line_addr_t x = line_of(bank_t'(b), set_t'(9), tag_t'('h500 + 16 * int'(snoop_op) + k));
      int xid;
      int id2 = -1;
      int sid = -1;
      int idx;
      int t;
      int gap;
      hold_line[x] = 1'b1;
      go_override[x] = GO_E;
      xid = push_op(0, LOP_READ, x, 1'b0, 0);
      wait_decided(xid, 400);
      idx = rt_busy_line(b, x);
      if (idx < 0) begin
        err($sformatf("r14: no read tracker for %s", hex(x)));
        continue;
      end
      t = cycle + 6;
      rts[b][idx].go_at = t;
      rts[b][idx].data_at = t;
      if (snoop_op) sid = push_snoop(SNP_INV, x, t + k - 2);
      else id2 = push_op(1, LOP_READ, x, 1'b0, t + k - 2);
      if (snoop_op) wait_answered(sid, 200);
      else wait_decided(id2, 200);
      gap = (snoop_op ? snoops[sid].entry : ops[id2].entry) - rts[b][idx].install_cycle;
      if (gap == 1) seen_next = 1'b1;
      if (snoop_op && snoops[sid].answered && snoops[sid].entry > rts[b][idx].install_cycle &&
          snoops[sid].rsp != RSP_I_HIT_SE)
        err($sformatf("r14: snoop %0d cycles behind the install answered %s, expected RSP_I_HIT_SE", gap,
                      snoops[sid].rsp.name()));
      if (!snoop_op && ops[id2].decided && gap > 0 && !ops[id2].first_hit)
        err($sformatf("r14: read %0d cycles behind the install missed", gap));
      hold_line.delete(x);
      wait_quiet(2000, "r14");
    end
    if (!seen_next) err("r14: no second op reached S0 in the cycle after the install");
    else note_covered(snoop_op ? "r14 snoop behind install" : "r14 read behind install");
  endtask

  // R15: SAME-SET OPS AROUND AN OWNERSHIP-WRITE HIT
  // Sixteen lines fill one set, and W, an E line, is the next pseudo-LRU victim after a read of every other line.
  // A full ownership write hits W (E to M, no tag write) while a read miss of another line of the set reaches S0
  // from two cycles before to four cycles after it, one offset per round. The miss must not take W's way as a
  // clean line, so W's data is kept: a read of W afterwards still hits M, and the model checks every victim.
  task automatic test_r15_own_write_victim();
    int b = 3;
    int set = 17;
    line_addr_t lines[$];
    line_state_e states[$];
    for (int round = 0; round < 7; round++) begin
      line_addr_t w;
      line_addr_t y;
      int wid;
      int yid;
      int t;
      lines.delete();
      states.delete();
      for (int i = 0; i < NumWays; i++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(set + round), tag_t'('h600 + i)));
        states.push_back(LINE_E);
      end
      establish(lines, states);
      wait_quiet(4000, "r15 setup");
      w = lines[0];
      // touch every other way, so W's way is the one the pseudo-LRU walk reaches
      for (int i = 1; i < NumWays; i++) void'(push_op(i % NumPorts, LOP_READ, lines[i], 1'b0, 0));
      wait_quiet(2000, "r15 touch");
      y = line_of(bank_t'(b), set_t'(set + round), tag_t'('h700 + round));
      t = cycle + 6;
      wid = push_op(0, LOP_WR_OWN, w, 1'b1, t);
      yid = push_op(1, LOP_READ, y, 1'b0, t + round - 2);
      wait_decided(wid, 200);
      wait_decided(yid, 400);
      wait_quiet(4000, "r15");
      if (state_of(w) != LINE_M)
        err($sformatf("r15: W %s is %s after its ownership write, expected M", hex(w), state_of(w).name()));
    end
    note_covered("r15 ownership write beside a same-set miss");
  endtask

  // SET HAZARD ON ONE SET
  // Back-to-back reads, ownership writes, weak and strong writes from four ports and snoops, all to 28
  // lines of one set (one hot line), with installs landing at random. Every S3 decision is checked against
  // the cache model: hits after installs, victims (lowest invalid way, else a way not in P), states written
  // by installs per GO state, and per-line decisions in S0 entry order. One phase per clean-victim policy,
  // drained in between. No cycle is aimed at; the set-hazard stall is exercised on every op.
  task automatic test_set_hazard_one_set();
    int b = int'(seed % NumBanks);
    int set = int'((seed * 29) % SetsPerBank);
    line_addr_t lines[28];
    go_i_pct = 5;
    go_err_pct = 3;
    go_lat_min = 4;
    go_lat_max = 50;
    dq_delay_max = 6;
    wt_issue_max = 12;
    wt_pull_max = 30;
    for (int i = 0; i < 28; i++) lines[i] = line_of(bank_t'(b), set_t'(set), tag_t'('h100 + 3 * i));

    for (int phase = 0; phase < 3; phase++) begin
      int made = 0;
      ctrl.clean_policy = (phase == 0) ? CLEAN_SILENT : (phase == 1) ? CLEAN_EVICT : CLEAN_EVICT_NO_DATA;
      while (made < 250) begin
        for (int p = 0; p < NumPorts; p++) begin
          if (port_q[p].size() < 3 && free_wbuf_count(p) > 2 && made < 250) begin
            line_addr_t line = (rnd(100) < 25) ? lines[0] : lines[1+rnd(27)];
            int pick = int'(rnd(100));
            lop_kind_e kind = (pick < 50) ? LOP_READ : (pick < 82) ? LOP_WR_OWN : (pick < 91) ? LOP_WR_WEAK :
                LOP_WR_STRONG;
            void'(push_op(p, kind, line, rnd(2) == 1, 0));
            made++;
          end
        end
        if (rnd(100) < 5 && snp_pending.size() < 6) begin
          line_addr_t line = (rnd(100) < 25) ? lines[0] : lines[1+rnd(27)];
          int pick = int'(rnd(3));
          if (!snoop_outstanding(line))
            void'(push_snoop((pick == 0) ? SNP_DATA : (pick == 1) ? SNP_INV : SNP_CUR, line, 0));
        end
        tick(1);
      end
      wait_quiet(30000, $sformatf("set hazard phase %0d", phase));
    end
  endtask

  // SNOOP ROWS
  // Snoops of lines in M, E and S with each opcode and of absent lines, of fills pending without the GO
  // (RspIHitI) and with the GO received (the snoop waits for the install and is answered from the installed
  // state), and of write trackers in each row of the snoop table. Each answer is compared with the expected
  // response written below. Answers that need no wait must come at S3 of the first pass (handshake + 3).
  // Reads afterwards check the state each snoop left.
  task automatic snoop_check(h2d_req_op_e opcode, line_addr_t line, d2h_rsp_op_e rsp);
    int sid = push_snoop(opcode, line, 0);
    wait_answered(sid, 200);
    if (!snoops[sid].answered) return;
    if (snoops[sid].rsp != rsp)
      err($sformatf("snoop rows: %s of %s answered %s, expected %s", opcode.name(), hex(line), snoops[sid].rsp.name(),
                    rsp.name()));
    if (snoops[sid].answer_cycle != snoops[sid].entry + 3)
      err($sformatf("snoop rows: %s of %s entered S0 at %0d, answered at %0d, expected S3 at %0d", opcode.name(),
                    hex(line), snoops[sid].entry, snoops[sid].answer_cycle, snoops[sid].entry + 3));
  endtask

  task automatic snoop_on_fill(lop_kind_e kind, line_addr_t line, go_state_e go, h2d_req_op_e opcode,
                               d2h_rsp_op_e rsp);
    int b = int'(bank_of(line));
    int id;
    int sid;
    int idx;
    go_override[line] = go;
    hold_line[line] = 1'b1;
    id = push_op(0, kind, line, 1'b0, 0);
    wait_decided(id, 200);
    idx = rt_busy_line(b, line);
    if (idx < 0) begin
      err($sformatf("snoop rows: no read tracker for %s", hex(line)));
      return;
    end
    release_line(line, 1, -1);
    for (int k = 0; k < 20 && !rts[b][idx].go; k++) tick(1);
    sid = push_snoop(opcode, line, 0);
    tick(60);
    if (snoops[sid].answered)
      err($sformatf("snoop rows: %s of %s answered at %0d with the GO in and no install", opcode.name(), hex(line),
                    snoops[sid].answer_cycle));
    rts[b][idx].data_at = cycle + 1;
    wait_answered(sid, 200);
    go_override.delete(line);
    if (!snoops[sid].answered) return;
    if (snoops[sid].rsp != rsp)
      err($sformatf("snoop rows: %s of %s after a %s fill answered %s, expected %s", opcode.name(), hex(line),
                    go.name(), snoops[sid].rsp.name(), rsp.name()));
    if (rts[b][idx].retire_cycle < 0 || snoops[sid].answer_cycle <= rts[b][idx].retire_cycle ||
        snoops[sid].answer_cycle - rts[b][idx].retire_cycle > SnoopParkBound)
      err($sformatf("snoop rows: snoop of %s answered at %0d, install retired at %0d (bound %0d)", hex(line),
                    snoops[sid].answer_cycle, rts[b][idx].retire_cycle, SnoopParkBound));
  endtask

  task automatic test_snoop_rows();
    int b = 2;
    line_addr_t lines[$];
    line_state_e states[$];
    line_addr_t line;
    line_state_e state_list[3] = '{LINE_M, LINE_E, LINE_S};
    h2d_req_op_e opcode_list[3] = '{SNP_DATA, SNP_INV, SNP_CUR};
    d2h_rsp_op_e expected[3][3] = '{
        '{RSP_S_FWD_M, RSP_I_FWD_M, RSP_I_FWD_M},
        '{RSP_S_HIT_SE, RSP_I_HIT_SE, RSP_V_HIT_V},
        '{RSP_S_HIT_SE, RSP_I_HIT_SE, RSP_V_HIT_V}
    };
    int id;
    int wt_base = 40;

    // cached lines
    for (int st = 0; st < 3; st++) begin
      for (int op = 0; op < 3; op++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(1 + 3 * st + op), tag_t'('h200 + 3 * st + op)));
        states.push_back(state_list[st]);
      end
    end
    establish(lines, states);
    wait_quiet(2000, "snoop rows setup");
    for (int st = 0; st < 3; st++) begin
      for (int op = 0; op < 3; op++) snoop_check(opcode_list[op], lines[3*st+op], expected[st][op]);
    end
    foreach (lines[i]) void'(push_op(i % NumPorts, LOP_READ, lines[i], 1'b0, 0));
    wait_quiet(2000, "snoop rows reads after snoops");

    // absent lines
    for (int op = 0; op < 3; op++) snoop_check(opcode_list[op], line_of(bank_t'(b), set_t'(20 + op), tag_t'('h280)),
                                               RSP_I_HIT_I);

    // fill pending without the GO
    line = line_of(bank_t'(b), set_t'(30), tag_t'('h290));
    hold_line[line] = 1'b1;
    id = push_op(1, LOP_READ, line, 1'b0, 0);
    wait_decided(id, 200);
    snoop_check(SNP_INV, line, RSP_I_HIT_I);
    snoop_check(SNP_DATA, line, RSP_I_HIT_I);
    release_line(line, 2, 4);
    wait_quiet(2000, "snoop rows fill without GO");

    // fills pending with the GO received
    snoop_on_fill(LOP_READ, line_of(bank_t'(b), set_t'(31), tag_t'('h291)), GO_M, SNP_DATA, RSP_S_FWD_M);
    snoop_on_fill(LOP_READ, line_of(bank_t'(b), set_t'(32), tag_t'('h292)), GO_E, SNP_INV, RSP_I_HIT_SE);
    snoop_on_fill(LOP_READ, line_of(bank_t'(b), set_t'(33), tag_t'('h293)), GO_S, SNP_CUR, RSP_V_HIT_V);
    snoop_on_fill(LOP_WR_OWN, line_of(bank_t'(b), set_t'(34), tag_t'('h294)), GO_E, SNP_INV, RSP_I_FWD_M);
    snoop_on_fill(LOP_READ, line_of(bank_t'(b), set_t'(35), tag_t'('h295)), GO_I, SNP_DATA, RSP_I_HIT_I);
    wait_quiet(2000, "snoop rows fills with GO");

    // write-tracker rows on lines that are not cached
    preload_wt(wt_base + 0, line_of(bank_t'(b), set_t'(50), tag_t'('h2a0)), D2H_DIRTY_EVICT, 1'b0, 1'b0);
    preload_wt(wt_base + 1, line_of(bank_t'(b), set_t'(51), tag_t'('h2a1)), D2H_CLEAN_EVICT, 1'b0, 1'b0);
    preload_wt(wt_base + 2, line_of(bank_t'(b), set_t'(52), tag_t'('h2a2)), D2H_CLEAN_EVICT_NO_DATA, 1'b0, 1'b0);
    preload_wt(wt_base + 3, line_of(bank_t'(b), set_t'(53), tag_t'('h2a3)), D2H_DIRTY_EVICT, 1'b1, 1'b0);
    preload_wt(wt_base + 4, line_of(bank_t'(b), set_t'(54), tag_t'('h2a4)), D2H_CLEAN_EVICT, 1'b1, 1'b0);
    preload_wt(wt_base + 5, line_of(bank_t'(b), set_t'(55), tag_t'('h2a5)), D2H_CLEAN_EVICT_NO_DATA, 1'b1, 1'b0);
    preload_wt(wt_base + 6, line_of(bank_t'(b), set_t'(56), tag_t'('h2a6)), D2H_DIRTY_EVICT, 1'b1, 1'b1);
    preload_wt(wt_base + 7, line_of(bank_t'(b), set_t'(57), tag_t'('h2a7)), D2H_WO_WR_INV, 1'b1, 1'b0);
    preload_wt(wt_base + 8, line_of(bank_t'(b), set_t'(58), tag_t'('h2a8)), D2H_CLEAN_EVICT, 1'b1, 1'b1);
    tick(2);
    snoop_check(SNP_INV, line_of(bank_t'(b), set_t'(50), tag_t'('h2a0)), RSP_I_FWD_M);
    snoop_check(SNP_DATA, line_of(bank_t'(b), set_t'(51), tag_t'('h2a1)), RSP_I_HIT_SE);
    snoop_check(SNP_INV, line_of(bank_t'(b), set_t'(52), tag_t'('h2a2)), RSP_I_HIT_SE);
    snoop_check(SNP_DATA, line_of(bank_t'(b), set_t'(53), tag_t'('h2a3)), RSP_I_FWD_M);
    snoop_check(SNP_CUR, line_of(bank_t'(b), set_t'(54), tag_t'('h2a4)), RSP_I_HIT_SE);
    snoop_check(SNP_INV, line_of(bank_t'(b), set_t'(55), tag_t'('h2a5)), RSP_I_HIT_SE);
    snoop_check(SNP_INV, line_of(bank_t'(b), set_t'(56), tag_t'('h2a6)), RSP_I_HIT_I);
    snoop_check(SNP_DATA, line_of(bank_t'(b), set_t'(57), tag_t'('h2a7)), RSP_I_HIT_I);
    snoop_check(SNP_INV, line_of(bank_t'(b), set_t'(58), tag_t'('h2a8)), RSP_I_HIT_I);
    if (wts[wt_base+3].busy && !wts[wt_base+3].data_left) err("snoop rows: issued DirtyEvict kept no data-left mark");
    for (int i = 0; i < 9; i++) wts[wt_base+i].hold = 1'b0;
    wait_quiet(2000, "snoop rows write trackers");

    for (int r = 0; r < NumRows; r++) begin
      if (row_hits[r] == 0) err($sformatf("snoop rows: row %s never used", snoop_row_e'(r)));
    end
  endtask

  // HIT UNDER MISS
  // Two misses in one set of a bank (a read and a partial ownership write) stay outstanding with their fills
  // held while 48 reads and ownership writes hit eight other lines of the bank from four ports. Each hit must
  // decide at S3 of its first pass (handshake + 3) while both misses are still outstanding. A second read of
  // the missing line, sent among the hits, waits for its fill and then hits.
  task automatic test_hit_under_miss();
    int b = 3;
    line_addr_t hits[$];
    line_state_e states[$];
    line_state_e pattern[8] = '{LINE_E, LINE_M, LINE_S, LINE_E, LINE_M, LINE_S, LINE_E, LINE_M};
    line_addr_t x = line_of(bank_t'(b), set_t'(80), tag_t'('h400));
    line_addr_t z = line_of(bank_t'(b), set_t'(80), tag_t'('h401));
    int xid;
    int zid;
    int again = -1;
    int ids[$];

    for (int i = 0; i < 8; i++) begin
      hits.push_back(line_of(bank_t'(b), set_t'(60 + i), tag_t'('h300 + i)));
      states.push_back(pattern[i]);
    end
    establish(hits, states);
    wait_quiet(2000, "hit under miss setup");

    hold_line[x] = 1'b1;
    hold_line[z] = 1'b1;
    go_override[x] = GO_E;
    xid = push_op(0, LOP_READ, x, 1'b0, 0);
    zid = push_op(1, LOP_WR_OWN, z, 1'b0, 0);
    wait_decided(xid, 200);
    wait_decided(zid, 200);

    for (int k = 0; k < 48; k++) begin
      int pick = int'(rnd(8));
      if (pattern[pick] != LINE_S && rnd(3) == 0) ids.push_back(push_op(k % NumPorts, LOP_WR_OWN, hits[pick], 1'b1, 0));
      else ids.push_back(push_op(k % NumPorts, LOP_READ, hits[pick], 1'b0, 0));
      if (k == 20) again = push_op(2, LOP_READ, x, 1'b0, 0);
    end
    foreach (ids[i]) wait_decided(ids[i], 1000);
    foreach (ids[i]) begin
      if (ops[ids[i]].decided && ops[ids[i]].decide_cycle != ops[ids[i]].entry + 3)
        err($sformatf("hit under miss: hit op %0d entered S0 at %0d, decided at %0d", ids[i], ops[ids[i]].entry,
                      ops[ids[i]].decide_cycle));
    end
    if (rt_busy_line(b, x) < 0 || rt_busy_line(b, z) < 0) err("hit under miss: a miss finished while its fill was held");
    if (ops[again].decided) err("hit under miss: second read of the missing line decided before its fill");

    release_line(x, 2, 6);
    release_line(z, 2, 6);
    wait_decided(again, 500);
    if (ops[again].decided && state_of(x) != LINE_E)
      err($sformatf("hit under miss: line left in %s after a GO-E fill", state_of(x).name()));
    go_override.delete(x);
  endtask

  // THREE OPS PARKED ON ONE LINE
  // Line X misses and its fill is held. B (read) parks on the read tracker, C (ownership write) parks behind
  // B and D (read) behind C. B takes replay entry 1 and C entry 0, because a parked read of line Y holds
  // entry 0 while B parks and leaves before C arrives. An older entry with the higher index catches a CAM
  // tail left on B: D would then chain behind B and could leave ahead of C. B, C and D must all wait for
  // the fill and then decide in arrival order.
  task automatic test_parked_chain_order();
    int b = 2;
    line_addr_t x = line_of(bank_t'(b), set_t'(30), tag_t'('h510));
    line_addr_t y = line_of(bank_t'(b), set_t'(31), tag_t'('h511));
    int ay;
    int by;
    int ax;
    int ids[3];

    hold_line[x] = 1'b1;
    hold_line[y] = 1'b1;
    go_override[x] = GO_E;
    ay = push_op(0, LOP_READ, y, 1'b0, 0);
    wait_decided(ay, 200);
    by = push_op(1, LOP_READ, y, 1'b0, 0);
    tick(20);
    ax = push_op(0, LOP_READ, x, 1'b0, 0);
    wait_decided(ax, 200);
    ids[0] = push_op(1, LOP_READ, x, 1'b0, 0);
    tick(20);
    if (ops[by].decided || ops[ids[0]].decided) err("parked chain: a read decided while its fill was held");

    release_line(y, 2, 4);
    wait_decided(by, 500);
    ids[1] = push_op(2, LOP_WR_OWN, x, 1'b1, 0);
    tick(20);
    ids[2] = push_op(3, LOP_READ, x, 1'b0, 0);
    tick(40);
    foreach (ids[i]) begin
      if (ops[ids[i]].decided) err($sformatf("parked chain: op %0d of line X decided while its fill was held", i));
    end

    release_line(x, 2, 4);
    foreach (ids[i]) wait_decided(ids[i], 1000);
    for (int i = 1; i < 3; i++) begin
      if (ops[ids[i]].decided && ops[ids[i-1]].decided && ops[ids[i]].decide_cycle <= ops[ids[i-1]].decide_cycle)
        err($sformatf("parked chain: op %0d decided at %0d, not after op %0d at %0d", i, ops[ids[i]].decide_cycle,
                      i - 1, ops[ids[i-1]].decide_cycle));
    end
    if (ops[ids[2]].decided && state_of(x) != LINE_M)
      err($sformatf("parked chain: line left in %s after GO-E and a full ownership write", state_of(x).name()));
    go_override.delete(x);
  endtask

  // SWEEP LOSSES
  // M, E and S lines in three sets of bank 1 (one set with three M lines) and one M line in bank 2, then a
  // link-down sweep run the way the maintenance unit runs it. Every M line must be reported exactly once
  // with its line address, and no clean line. Afterwards every line must miss.
  task automatic test_sweep_lost_lines();
    line_addr_t lines[$];
    line_state_e states[$];
    line_addr_t expected[$];
    int ids[$];
    int start;
    for (int i = 0; i < 3; i++) begin
      lines.push_back(line_of(bank_t'(1), set_t'(40), tag_t'('h600 + i)));
      states.push_back(LINE_M);
    end
    lines.push_back(line_of(bank_t'(1), set_t'(40), tag_t'('h603)));
    states.push_back(LINE_E);
    lines.push_back(line_of(bank_t'(1), set_t'(41), tag_t'('h604)));
    states.push_back(LINE_M);
    lines.push_back(line_of(bank_t'(1), set_t'(41), tag_t'('h605)));
    states.push_back(LINE_S);
    lines.push_back(line_of(bank_t'(1), set_t'(42), tag_t'('h606)));
    states.push_back(LINE_E);
    lines.push_back(line_of(bank_t'(2), set_t'(42), tag_t'('h607)));
    states.push_back(LINE_M);
    establish(lines, states);
    wait_quiet(2000, "sweep setup");
    foreach (lines[i]) if (states[i] == LINE_M) expected.push_back(lines[i]);

    swept_lost.delete();
    link_active = 1'b0;
    for (int b = 0; b < NumBanks; b++) sweep_set[b] = 0;
    sweeping = 1'b1;
    start = cycle;
    while (sweeping && cycle - start < 6000) tick(1);
    if (sweeping) err("sweep: did not end");
    tick(4);

    if (swept_lost.size() != expected.size())
      err($sformatf("sweep: %0d lines reported lost, %0d M lines were cached", swept_lost.size(), expected.size()));
    foreach (expected[i]) begin
      int seen = 0;
      foreach (swept_lost[k]) if (swept_lost[k] == expected[i]) seen++;
      if (seen != 1) err($sformatf("sweep: M line %s reported %0d times", hex(expected[i]), seen));
    end

    // the sweep left every set empty
    for (int b = 0; b < NumBanks; b++) begin
      for (int s = 0; s < SetsPerBank; s++) begin
        for (int w = 0; w < NumWays; w++) cache_state[b][s][w] = LINE_I;
      end
    end
    foreach (lines[i]) ids.push_back(push_op(i % NumPorts, LOP_READ, lines[i], 1'b0, 0));
    foreach (ids[i]) wait_decided(ids[i], 1000);
    foreach (ids[i]) begin
      if (ops[ids[i]].decided && rt_busy_line(int'(bank_of(lines[i])), lines[i]) < 0 && state_of(lines[i]) == LINE_I)
        err($sformatf("sweep: read of %s after the sweep neither missed nor filled", hex(lines[i])));
    end
    wait_quiet(4000, "sweep drain");
  endtask

  // ALLOCATION HOLD WITH NO BUSY READ TRACKER
  // The H2D error lane can hold read-tracker allocation of every bank while bank 1 has no busy tracker. A read miss,
  // or an ownership write to an S line, reaches its first S3 inside the hold, which starts zero to two cycles before it
  // and lasts one to six cycles. The op must park, since no tracker is free, and decide within AllocWakeBound cycles
  // of the hold's end, because no retire of bank 1 comes to wake it.
  task automatic test_alloc_hold_wake(bit upgrade);
    int b = 1;
    int lens[4] = '{1, 2, 3, 6};
    int round = 0;
    for (int li = 0; li < 4; li++) begin
      for (int lead = 0; lead < 3 && lead < lens[li]; lead++) begin
        line_addr_t x = line_of(bank_t'(b), set_t'(70 + round), tag_t'('h580 + 2 * round + int'(upgrade)));
        int id;
        int first_s3;
        if (upgrade) begin
          line_addr_t lines[$];
          line_state_e states[$];
          lines.push_back(x);
          states.push_back(LINE_S);
          establish(lines, states);
        end
        wait_quiet(2000, "alloc hold setup");
        if (rt_busy_count(b) != 0) err($sformatf("alloc hold: bank %0d has busy read trackers before the hold", b));
        hold_lead = lead;
        hold_len = lens[li];
        id = push_op(round % NumPorts, upgrade ? LOP_WR_OWN : LOP_READ, x, 1'b0, cycle + 4);
        hold_trigger_id = id;
        wait_decided(id, 300);
        hold_trigger_id = -1;
        first_s3 = ops[id].entry + 3;
        if (first_s3 < alloc_hold_from || first_s3 > alloc_hold_to)
          err($sformatf("alloc hold: schedule missed, first S3 at %0d, hold %0d to %0d", first_s3, alloc_hold_from,
                        alloc_hold_to));
        if (ops[id].decided && ops[id].decide_cycle <= alloc_hold_to)
          err($sformatf("alloc hold: op decided at %0d inside the hold (%0d to %0d)", ops[id].decide_cycle,
                        alloc_hold_from, alloc_hold_to));
        if (ops[id].decided && ops[id].decide_cycle - alloc_hold_to > AllocWakeBound)
          err($sformatf("alloc hold: op decided %0d cycles after a hold of %0d ended (bound %0d)",
                        ops[id].decide_cycle - alloc_hold_to, hold_len, AllocWakeBound));
        if (ops[id].decided && rt_busy_line(b, x) < 0) err($sformatf("alloc hold: no read tracker for %s", hex(x)));
        wait_quiet(2000, "alloc hold");
        if (upgrade && state_of(x) != LINE_M)
          err($sformatf("alloc hold: %s is %s after its ownership write, expected M", hex(x), state_of(x).name()));
        round++;
      end
    end
    note_covered(upgrade ? "alloc hold ownership upgrade" : "alloc hold read miss");
  endtask

  // R14: READ BEHIND THE REPLAY OF ITS LINE
  // Read A of line X parks on the read tracker of X, whose fill is held. The fill is released and a second read B
  // of X is pushed so that it reaches S0 from about three cycles before to five after A's replay, one offset per
  // line. A leaves S3 and frees its replay entry while B is in S0, S1 or S2. B must neither park behind the freed
  // entry nor pass A: it must decide after A, as a hit of the installed line.
  task automatic test_r14_behind_replay();
    int b = 2;
    int seen[int];
    for (int k = 0; k < 10; k++) begin
      line_addr_t x = line_of(bank_t'(b), set_t'(11), tag_t'('h520 + k));
      int mid;
      int aid;
      int bid;
      int idx;
      int t;
      int gap;
      hold_line[x] = 1'b1;
      go_override[x] = GO_E;
      mid = push_op(0, LOP_READ, x, 1'b0, 0);
      wait_decided(mid, 400);
      idx = rt_busy_line(b, x);
      if (idx < 0) begin
        err($sformatf("r14 replay: no read tracker for %s", hex(x)));
        continue;
      end
      aid = push_op(1, LOP_READ, x, 1'b0, 0);
      tick(20);
      if (ops[aid].decided) err("r14 replay: read A decided while the fill was held");
      t = cycle + 6;
      rts[b][idx].go_at = t;
      rts[b][idx].data_at = t;
      bid = push_op(2, LOP_READ, x, 1'b0, t + k);
      wait_decided(aid, 200);
      wait_decided(bid, 200);
      if (ops[aid].decided && ops[bid].decided) begin
        // A's replay entered S0 three cycles before its decision
        gap = ops[bid].entry - (ops[aid].decide_cycle - 3);
        seen[gap] = 1;
        if (ops[bid].decide_cycle <= ops[aid].decide_cycle)
          err($sformatf("r14 replay: B %0d cycles behind A's replay decided at %0d, A at %0d", gap,
                        ops[bid].decide_cycle, ops[aid].decide_cycle));
      end
      hold_line.delete(x);
      go_override.delete(x);
      wait_quiet(2000, "r14 replay");
      if (state_of(x) != LINE_E) err($sformatf("r14 replay: %s left in %s, expected E", hex(x), state_of(x).name()));
    end
    for (int gap = 1; gap <= 3; gap++) begin
      if (!seen.exists(gap)) err($sformatf("r14 replay: no read reached S0 %0d cycles behind the replay", gap));
    end
    foreach (seen[gap]) $display("r14 replay: B reached S0 %0d cycles behind A's replay", gap);
    note_covered("r14 read behind replay");
  endtask

  // R15: SNOOP AROUND AN OWNERSHIP-WRITE HIT
  // A full ownership write W hits line X in E and writes M with a masked state write and no tag write. A SnpInv of X
  // reaches S0 from three cycles before to four after W, one offset per line. The answer follows the order the two
  // take in S0: RspIHitSE before W, then W misses and fills, and RspIFwdM after W, which leaves X invalid.
  task automatic test_r15_snoop_own_write();
    int b = 3;
    int seen[int];
    for (int k = 0; k < 8; k++) begin
      line_addr_t x = line_of(bank_t'(b), set_t'(24 + k), tag_t'('h640 + k));
      line_addr_t lines[$];
      line_state_e states[$];
      int wid;
      int sid;
      int t;
      int gap;
      lines.push_back(x);
      states.push_back(LINE_E);
      establish(lines, states);
      wait_quiet(2000, "r15 own write setup");
      go_override[x] = GO_E;
      t = cycle + 6;
      wid = push_op(0, LOP_WR_OWN, x, 1'b1, t);
      sid = push_snoop(SNP_INV, x, t + k - 3);
      wait_decided(wid, 400);
      wait_answered(sid, 400);
      wait_quiet(2000, "r15 own write");
      go_override.delete(x);
      if (!ops[wid].decided || !snoops[sid].answered) continue;
      gap = snoops[sid].entry - ops[wid].entry;
      seen[gap] = 1;
      if (gap < 0 && snoops[sid].rsp != RSP_I_HIT_SE)
        err($sformatf("r15 own write: snoop %0d cycles ahead of W answered %s, expected RSP_I_HIT_SE", -gap,
                      snoops[sid].rsp.name()));
      if (gap > 0 && snoops[sid].rsp != RSP_I_FWD_M)
        err($sformatf("r15 own write: snoop %0d cycles behind W answered %s, expected RSP_I_FWD_M", gap,
                      snoops[sid].rsp.name()));
      if (gap < 0 && state_of(x) != LINE_M)
        err($sformatf("r15 own write: %s is %s after the snoop and a filled write, expected M", hex(x),
                      state_of(x).name()));
      if (gap > 0 && state_of(x) != LINE_I)
        err($sformatf("r15 own write: %s is %s after the snoop, expected I", hex(x), state_of(x).name()));
    end
    for (int gap = -2; gap <= 4; gap++) begin
      if (gap != 0 && !seen.exists(gap))
        err($sformatf("r15 own write: no snoop reached S0 %0d cycles from W", gap));
    end
    note_covered("r15 snoop around an ownership write");
  endtask

  // R15: READ AND SNOOP AROUND A SNOOP STATE CHANGE
  // Sixteen lines fill one set: X in E, Z in M and the rest in E. A SnpInv of X takes X's way to I with a masked
  // state write. Either a read miss of Y, a new line of the set, or a SnpData of Z reaches S0 from two cycles before
  // to four after it, one offset per round. A read behind the snoop must take X's way, now the only invalid one,
  // and a read ahead of it a pseudo-LRU victim. The SnpData must answer RspSFwdM and leave Z in S in every round, and
  // the SnpInv RspIHitSE unless the read took X first. The model checks every victim and answer.
  task automatic test_r15_snoop_change(bit second_snoop);
    int b = 1;
    int seen[int];
    for (int k = 0; k < 8; k++) begin
      int set = 90 + 8 * int'(second_snoop) + k;
      line_addr_t lines[$];
      line_state_e states[$];
      line_addr_t x;
      line_addr_t y = line_of(bank_t'(b), set_t'(set), tag_t'('h7f0 + k));
      line_addr_t z;
      int x_way;
      int sid;
      int id2 = -1;
      int sid2 = -1;
      int t;
      int gap;
      int entry2;
      for (int i = 0; i < NumWays; i++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(set), tag_t'('h740 + 16 * k + i)));
        states.push_back((i == 1) ? LINE_M : LINE_E);
      end
      establish(lines, states);
      wait_quiet(4000, "r15 snoop change setup");
      x = lines[3];
      z = lines[1];
      x_way = find_way(b, x);
      t = cycle + 6;
      // snoops of a bank enter in push order
      if (second_snoop && k < 2) sid2 = push_snoop(SNP_DATA, z, t + k - 2);
      sid = push_snoop(SNP_INV, x, t);
      if (second_snoop && k >= 2) sid2 = push_snoop(SNP_DATA, z, t + k - 2);
      if (!second_snoop) id2 = push_op(0, LOP_READ, y, 1'b0, t + k - 2);
      wait_answered(sid, 400);
      if (second_snoop) wait_answered(sid2, 400);
      else wait_decided(id2, 400);
      wait_quiet(4000, "r15 snoop change");
      if (!snoops[sid].answered) continue;
      entry2 = second_snoop ? snoops[sid2].entry : ops[id2].entry;
      gap = entry2 - snoops[sid].entry;
      seen[gap] = 1;
      if (second_snoop) begin
        if (snoops[sid2].answered && snoops[sid2].rsp != RSP_S_FWD_M)
          err($sformatf("r15 snoop change: SnpData of Z %0d cycles from the SnpInv answered %s, expected RSP_S_FWD_M",
                        gap, snoops[sid2].rsp.name()));
        if (state_of(z) != LINE_S)
          err($sformatf("r15 snoop change: Z is %s after SnpData, expected S", state_of(z).name()));
        if (snoops[sid].rsp != RSP_I_HIT_SE)
          err($sformatf("r15 snoop change: SnpInv of X answered %s, expected RSP_I_HIT_SE", snoops[sid].rsp.name()));
      end else if (gap > 0 && find_way(b, y) != x_way) begin
        err($sformatf("r15 snoop change: read of Y %0d cycles behind the SnpInv took way %0d, expected X's way %0d",
                      gap, find_way(b, y), x_way));
      end
      if (state_of(x) != LINE_I && !(second_snoop == 1'b0 && gap < 0 && find_way(b, y) == x_way))
        err($sformatf("r15 snoop change: X is %s after SnpInv, expected I", state_of(x).name()));
    end
    for (int gap = -2; gap <= 4; gap++) begin
      if (gap != 0 && !seen.exists(gap))
        err($sformatf("r15 snoop change: the second op never reached S0 %0d cycles from the SnpInv", gap));
    end
    note_covered(second_snoop ? "r15 snoop around a snoop state change" : "r15 read around a snoop state change");
  endtask

  // FOUR BANKS TAKE ENTRIES IN ONE CYCLE
  // A partial weak write of an absent line (bank 0), a full strong write of an absent line (bank 1), a read miss
  // whose victim is an M line (bank 2) and a partial strong write of an M line (bank 3) decide in one cycle. The
  // writes wait at their lane heads for an entry (and the weak one for a slot), so the read is sent from zero to five
  // cycles after them, one offset per round, and at least one round must put all four S3 decisions in one cycle. Each allocation must use
  // the entry the model placed in its bank: the claims of the writes, the victim register of the read.
  task automatic test_alloc_four_banks();
    int set2 = 40;
    line_addr_t lines[$];
    line_state_e states[$];
    int together = 0;
    for (int i = 0; i < NumWays; i++) begin
      lines.push_back(line_of(bank_t'(2), set_t'(set2), tag_t'('h700 + i)));
      states.push_back(LINE_M);
    end
    for (int r = 0; r < 6; r++) begin
      lines.push_back(line_of(bank_t'(3), set_t'(41 + r), tag_t'('h740 + r)));
      states.push_back(LINE_M);
    end
    establish(lines, states);
    wait_quiet(4000, "four banks setup");
    for (int r = 0; r < 6; r++) begin
      int ids[4];
      int t = cycle + 4;
      line_addr_t miss = line_of(bank_t'(2), set_t'(set2), tag_t'('h780 + r));
      go_override[miss] = GO_M;
      wt_allocs_max = 0;
      ids[0] = push_op(0, LOP_WR_WEAK, line_of(bank_t'(0), set_t'(60 + r), tag_t'('h7a0 + r)), 1'b0, t);
      ids[1] = push_op(1, LOP_WR_STRONG, line_of(bank_t'(1), set_t'(60 + r), tag_t'('h7b0 + r)), 1'b1, t);
      ids[2] = push_op(2, LOP_READ, miss, 1'b0, t + r);
      ids[3] = push_op(3, LOP_WR_STRONG, line_of(bank_t'(3), set_t'(41 + r), tag_t'('h740 + r)), 1'b0, t);
      for (int k = 0; k < 4; k++) wait_decided(ids[k], 600);
      if (ops[ids[2]].decide_cycle == ops[ids[0]].decide_cycle && ops[ids[1]].decide_cycle == ops[ids[0]].decide_cycle)
        begin
        // the strong write of bank 3 decides later, after its evict, which is what left in that cycle
        if (wt_allocs_max == 4) together++;
      end
      wait_quiet(4000, "four banks round");
      go_override.delete(miss);
    end
    if (together == 0) err("four banks: no round had four allocations in one cycle");
    else note_covered("four banks allocate in one cycle");
  endtask

  // WEAK SLOTS UNDER WEAK_WRITE_CAP
  // At caps 1, 2 and 3, six weak writes per bank from four ports, a third of them to M lines that must leave
  // first. The model grants slots under the cap, so the weak trackers busy must reach the cap and never pass it,
  // and every write must finish. Then, at cap 3 with no write entry refilled, three banks hold unclaimed slots;
  // the cap drops to 1 and the recall must bring every held slot back within RecallBound cycles, after which no
  // more than one weak tracker is ever busy.
  task automatic test_weak_caps();
    line_addr_t lines[$];
    line_state_e states[$];
    int n = 0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 6; k++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(80 + k), tag_t'('h800 + k)));
        states.push_back(LINE_M);
      end
    end
    establish(lines, states);
    wait_quiet(4000, "weak caps setup");
    for (int cap = 1; cap <= 3; cap++) begin
      ctrl.weak_write_cap = (WrTrkW + 1)'(cap);
      weak_recall_next = 1'b1;
      tick(2);
      weak_busy_max = weak_busy;
      for (int b = 0; b < NumBanks; b++) begin
        for (int k = 0; k < 6; k++) begin
          line_addr_t line = (k % 3 == 0) ? line_of(bank_t'(b), set_t'(80 + 2 * (cap - 1) + k / 3), tag_t'('h800 + 2 * (cap - 1) + k / 3)) :
              line_of(bank_t'(b), set_t'(90 + k), tag_t'('h900 + 16 * cap + k));
          void'(push_op(n % NumPorts, LOP_WR_WEAK, line, k % 2 == 1, 0));
          n++;
        end
      end
      wait_quiet(20000, $sformatf("weak caps %0d", cap));
      tick(4);
      if (weak_busy_max != cap)
        err($sformatf("weak caps: cap %0d, weak write trackers busy reached %0d", cap, weak_busy_max));
      if (slots_out != 0 || weak_busy != 0)
        err($sformatf("weak caps: cap %0d, %0d slots out and %0d weak trackers busy at rest", cap, slots_out, weak_busy));
    end

    // lower the cap below the slots held
    ctrl.weak_write_cap = (WrTrkW + 1)'(3);
    weak_recall_next = 1'b1;
    tick(2);
    // idle banks have given their write entries back, and none is refilled now
    refill_hold = 1'b1;
    tick(4);
    for (int b = 0; b < NumBanks; b++) begin
      if (w_reg[b] >= 0) err($sformatf("weak caps: bank %0d write register still full", b));
      void'(push_op(b, LOP_WR_WEAK, line_of(bank_t'(b), set_t'(101), tag_t'('ha10 + b)), 1'b1, 0));
    end
    begin
      int start = cycle;
      while (slots_out < 3 && cycle - start < 200) tick(1);
    end
    if (slots_out != 3) err($sformatf("weak caps: %0d slots held with four banks waiting at cap 3", slots_out));
    tick(10);
    ctrl.weak_write_cap = (WrTrkW + 1)'(1);
    weak_recall_next = 1'b1;
    weak_busy_max = 0;
    tick(RecallBound + 3);
    if (slots_out > 1) err($sformatf("weak caps: %0d slots out after the recall, cap 1", slots_out));
    note_covered("weak slots recalled");
    refill_hold = 1'b0;
    wait_quiet(8000, "weak caps after the recall");
    if (weak_busy_max > 1) err($sformatf("weak caps: %0d weak trackers busy after the cap was lowered to 1", weak_busy_max));
    ctrl.weak_write_cap = (WrTrkW + 1)'(32);
    weak_recall_next = 1'b1;
  endtask

  // R31: WEAK WRITE STREAMS AND READS OF ONE BANK
  // Four ports each stream 24 weak writes of absent lines into one bank and, on their own read lanes, 40 reads of
  // lines the bank holds. Writes wait at their lane heads for the write entry and a slot, so S0 must take a port op
  // in every cycle a read lane is valid, the reads keep their rate, and every weak write is claimed exactly once,
  // with no entry returned.
  task automatic test_r31_weak_stream();
    int b = int'(seed % NumBanks);
    line_addr_t hits[$];
    line_state_e states[$];
    int writes = 0;
    int reads = 0;
    int lost = 0;
    int window = 0;
    int claims0;
    int returns0;
    int write_ids[$];
    int read_ids[$];
    dq_delay_max = 0;
    for (int k = 0; k < 8; k++) begin
      hits.push_back(line_of(bank_t'(b), set_t'(120 + k), tag_t'('hb00 + k)));
      states.push_back(LINE_E);
    end
    establish(hits, states);
    wait_quiet(4000, "r31 setup");
    split_lanes = 1'b1;
    claims0 = claims[b];
    returns0 = returns[b];
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < 24; k++) begin
        write_ids.push_back(push_op(p, LOP_WR_WEAK, line_of(bank_t'(b), set_t'(130 + k), tag_t'('hc00 + 32 * p + k)),
                                    k % 2 == 0, 0));
      end
      for (int k = 0; k < 40; k++) read_ids.push_back(push_op(p, LOP_READ, hits[(p + k) % 8], 1'b0, 0));
    end
    // S0 takes a port op in every cycle that a read of the bank waits
    while (window < 4000) begin
      bit read_waits = 1'b0;
      bit taken = 1'b0;
      for (int p = 0; p < NumPorts; p++) begin
        read_waits |= lineop.valid[b][2*p];
        taken |= lineop.ready[b][2*p] || lineop.ready[b][2*p+1];
      end
      if (!read_waits) begin
        bit left = 1'b0;
        for (int p = 0; p < NumPorts; p++) left |= port_rq[p].size() != 0;
        if (!left) break;
      end
      if (read_waits && !taken) lost++;
      tick(1);
      window++;
    end
    wait_quiet(20000, "r31 drain");
    foreach (write_ids[i]) writes += int'(ops[write_ids[i]].decided);
    foreach (read_ids[i]) reads += int'(ops[read_ids[i]].decided && ops[read_ids[i]].decide_cycle == ops[read_ids[i]].entry + 3);
    if (lost > window / 50)
      err($sformatf("r31: S0 took no port op in %0d of %0d cycles in which a read waited", lost, window));
    if (reads != read_ids.size()) err($sformatf("r31: %0d of %0d reads hit at their first pass", reads, read_ids.size()));
    if (writes != write_ids.size()) err($sformatf("r31: %0d of %0d weak writes decided", writes, write_ids.size()));
    if (claims[b] - claims0 != write_ids.size())
      err($sformatf("r31: %0d claims for %0d weak writes", claims[b] - claims0, write_ids.size()));
    if (returns[b] != returns0) err($sformatf("r31: %0d claimed entries returned", returns[b] - returns0));
    $display("INFO r31: %0d reads over %0d cycles, %0d cycles lost", read_ids.size(), window, lost);
    split_lanes = 1'b0;
  endtask

  // R29: WHOLE-CACHE FLUSH WITH ENTRIES HELD
  // M lines in every bank, then a flush of every set (flush_hold high) while the banks hold their write and
  // victim entries. Every M line must leave with a DirtyEvict on the victim entry of its bank, a set whose victim
  // register is empty must be flushed again, and once the evicts retire trackers_idle must rise in every bank with
  // both registers still full.
  task automatic test_r29_flush_held();
    line_addr_t lines[$];
    line_state_e states[$];
    int m_lines = 0;
    int start;
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 10; k++) begin
        lines.push_back(line_of(bank_t'(b), set_t'((k * 23 + b) % SetsPerBank), tag_t'('hd00 + k)));
        states.push_back(LINE_M);
        m_lines++;
      end
      for (int k = 0; k < 2; k++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(7), tag_t'('hd80 + k)));
        states.push_back(LINE_M);
        m_lines++;
      end
    end
    establish(lines, states);
    wait_quiet(4000, "r29 setup");
    for (int b = 0; b < NumBanks; b++) begin
      if (wt.held_write_valid[b] || !wt.held_victim_valid[b])
        err($sformatf("r29: bank %0d at rest holds write entry %0b and victim entry %0b, expected 0 and 1", b,
                      wt.held_write_valid[b], wt.held_victim_valid[b]));
    end
    flushing = 1'b1;
    start = cycle;
    while ((flush_set[0] < SetsPerBank || flush_set[1] < SetsPerBank || flush_set[2] < SetsPerBank ||
            flush_set[3] < SetsPerBank) && cycle - start < 20000) begin
      // starve the victim registers for a while, so flush ops come again
      refill_hold = (cycle - start) >= 20 && (cycle - start) < 200;
      tick(1);
    end
    refill_hold = 1'b0;
    flushing = 1'b0;
    wait_quiet(8000, "r29 evicts");
    tick(4);
    if (flush_evictions != m_lines) err($sformatf("r29: %0d flush evicts for %0d M lines", flush_evictions, m_lines));
    if (flush_agains == 0) err("r29: no flush op came again while the victim registers were empty");
    foreach (lines[i]) if (state_of(lines[i]) != LINE_I) err($sformatf("r29: %s still %s", hex(lines[i]), state_of(lines[i]).name()));
    if (maint.trackers_idle != '1) err($sformatf("r29: trackers_idle %b after the flush", maint.trackers_idle));
    for (int b = 0; b < NumBanks; b++) begin
      if (!wt.held_victim_valid[b]) err($sformatf("r29: bank %0d holds no victim entry after the flush", b));
    end
    note_covered("flush with entries held");
  endtask

  // R30: LONG IDLE WITH A SHORT TIMEOUT TICK
  // TIMEOUT_TICK 16, M lines filling one set per bank, then 6,000 idle cycles with every bank holding its entries.
  // Then strong and weak writes and read misses with M victims in every bank. The entries held through the idle
  // must be used, and no tracker may live as long as the timeout from its allocation (checked at each retire).
  task automatic test_r30_idle_timeout();
    line_addr_t lines[$];
    line_state_e states[$];
    int idle_mark;
    int old_used[NumBanks];
    int n = 0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int w = 0; w < NumWays; w++) begin
        lines.push_back(line_of(bank_t'(b), set_t'(150), tag_t'('he00 + w)));
        states.push_back(LINE_M);
      end
    end
    establish(lines, states);
    wait_quiet(4000, "r30 setup");
    ctrl.timeout_tick = 16;
    idle_mark = cycle;
    tick(6000);
    for (int b = 0; b < NumBanks; b++) begin
      old_used[b] = 0;
      if (v_reg[b] < 0) err($sformatf("r30: bank %0d holds no victim entry after the idle", b));
    end
    for (int b = 0; b < NumBanks; b++) begin
      for (int k = 0; k < 4; k++) begin
        line_addr_t miss = line_of(bank_t'(b), set_t'(150), tag_t'('he40 + k));
        go_override[miss] = GO_M;
        void'(push_op(n % NumPorts, LOP_READ, miss, 1'b0, 0));
        void'(push_op((n + 1) % NumPorts, LOP_WR_STRONG, line_of(bank_t'(b), set_t'(160 + k), tag_t'('he80 + k)), k % 2 == 1, 0));
        void'(push_op((n + 2) % NumPorts, LOP_WR_WEAK, line_of(bank_t'(b), set_t'(170 + k), tag_t'('hec0 + k)), k % 2 == 0, 0));
        n++;
      end
    end
    begin
      int start = cycle;
      while (cycle - start < 400) begin
        for (int b = 0; b < NumBanks; b++) begin
          for (int i = b; i < NumWrTrk; i += NumBanks) begin
            if (wts[i].busy && wts[i].alloc_cycle == cycle && held_since[i] >= 0 && held_since[i] < idle_mark) old_used[b]++;
          end
        end
        tick(1);
      end
    end
    wait_quiet(8000, "r30 drain");
    for (int b = 0; b < NumBanks; b++) begin
      if (old_used[b] < 1) err($sformatf("r30: bank %0d did not use the victim entry it held through the idle", b));
    end
    $display("INFO r30: longest write-tracker life %0d cycles, timeout after %0d", wt_life_max,
             TimeoutTicks * int'(ctrl.timeout_tick));
    ctrl.timeout_tick = '0;
  endtask

  // S3 OUTCOMES FOLLOWED IN THE SAME SET
  // Op A of each S3 outcome (a miss taking an invalid, clean or dirty victim, a read hit, an ownership hit of E and
  // M, an upgrade of S, an install of each GO state, a snoop of each state change, an uncached write evicting a dirty
  // or dropping a clean line) is followed by op B of the same set, whose S0 entry comes 1 to 5 cycles after A's. B is
  // a read, an ownership, weak or strong write or a snoop, of A's line, of another line of the set or of a new one.
  // The model checks both decisions, pseudo-LRU victims exactly, and every line of the set is read afterwards.
  typedef enum int {
    FA_MISS_INVALID,
    FA_MISS_CLEAN,
    FA_MISS_DIRTY,
    FA_READ_HIT,
    FA_OWN_E,
    FA_OWN_M,
    FA_UPGRADE_S,
    FA_INSTALL_M,
    FA_INSTALL_E,
    FA_INSTALL_S,
    FA_INSTALL_I,
    FA_SNP_INV_E,
    FA_SNP_DATA_M,
    FA_SNP_INV_M,
    FA_SNP_DATA_E,
    FA_SNP_CUR,
    FA_STRONG_M,
    FA_STRONG_E
  } follow_first_e;

  typedef enum int {
    FB_READ_SAME,
    FB_READ_OTHER,
    FB_READ_NEW,
    FB_OWN_OTHER,
    FB_OWN_NEW,
    FB_STRONG_OTHER,
    FB_WEAK_NEW,
    FB_SNP_INV_SAME,
    FB_SNP_DATA_OTHER
  } follow_next_e;

  int follow_round;

  function automatic bit follow_is_install(follow_first_e a);
    return a inside {FA_INSTALL_M, FA_INSTALL_E, FA_INSTALL_S, FA_INSTALL_I};
  endfunction

  function automatic bit follow_is_snoop(follow_first_e a);
    return a inside {FA_SNP_INV_E, FA_SNP_DATA_M, FA_SNP_INV_M, FA_SNP_DATA_E, FA_SNP_CUR};
  endfunction

  // One round on a fresh set. The op A is offered at t and B at t + offset, and the distance of their S0 entries
  // is returned (-100 when either did not enter).
  task automatic follow_round_run(follow_first_e a, follow_next_e bop, int offset, output int gap, output int late_a,
                                 output int late_b);
    int b = follow_round % NumBanks;
    int set = (follow_round / NumBanks) % SetsPerBank;
    int tag_base = 'h2000 + 64 * follow_round;
    line_addr_t lines[$];
    line_state_e states[$];
    line_addr_t x;
    line_addr_t other;
    line_addr_t fresh;
    line_state_e x_state;
    int filled;
    int a_id = -1;
    int a_sid = -1;
    int a_rt = -1;
    int b_id = -1;
    int b_sid = -1;
    int t;
    int a_entry;
    int b_entry;
    late_a = 0;
    late_b = 0;
    follow_round++;
    gap = -100;

    // SET CONTENTS
    x_state = LINE_E;
    if (a inside {FA_OWN_M, FA_SNP_DATA_M, FA_SNP_INV_M, FA_STRONG_M}) x_state = LINE_M;
    if (a == FA_UPGRADE_S) x_state = LINE_S;
    filled = (a == FA_MISS_INVALID) ? 8 : (follow_is_install(a) ? NumWays - 1 : NumWays);
    for (int i = 0; i < filled; i++) begin
      line_state_e st = (i % 3 == 0) ? LINE_E : (i % 3 == 1) ? LINE_M : LINE_S;
      if (a == FA_MISS_CLEAN) st = LINE_E;
      if (a == FA_MISS_DIRTY) st = LINE_M;
      if (i == 0 && !follow_is_install(a) && !(a inside {FA_MISS_INVALID, FA_MISS_CLEAN, FA_MISS_DIRTY})) st = x_state;
      lines.push_back(line_of(bank_t'(b), set_t'(set), tag_t'(tag_base + i)));
      states.push_back(st);
    end
    establish(lines, states);
    wait_quiet(4000, "s3 follow setup");
    // touch the ways in a fixed order so the pseudo-LRU victim is not simply way 0
    for (int i = filled - 1; i >= 0; i -= 2) void'(push_op(i % NumPorts, LOP_READ, lines[i], 1'b0, 0));
    wait_quiet(2000, "s3 follow touch");

    x = lines[0];
    other = lines[1];
    fresh = line_of(bank_t'(b), set_t'(set), tag_t'(tag_base + 40));
    if (a inside {FA_MISS_INVALID, FA_MISS_CLEAN, FA_MISS_DIRTY} || follow_is_install(a))
      x = line_of(bank_t'(b), set_t'(set), tag_t'(tag_base + 32));

    // an install needs its read miss first, held until the GO is given
    if (follow_is_install(a)) begin
      int id;
      hold_line[x] = 1'b1;
      go_override[x] = (a == FA_INSTALL_M) ? GO_M : (a == FA_INSTALL_E) ? GO_E : (a == FA_INSTALL_S) ? GO_S : GO_I;
      id = push_op(0, LOP_READ, x, 1'b0, 0);
      wait_decided(id, 400);
      a_rt = rt_busy_line(b, x);
      if (a_rt < 0) begin
        err($sformatf("s3 follow: no read tracker for %s", hex(x)));
        hold_line.delete(x);
        go_override.delete(x);
        return;
      end
    end

    // OPS A AND B
    t = cycle + 8;
    if (follow_is_install(a)) begin
      hold_line.delete(x);
      rts[b][a_rt].go_at = t;
      rts[b][a_rt].data_at = t;
      rts[b][a_rt].install_cycle = -1;
    end else if (follow_is_snoop(a)) begin
      h2d_req_op_e opcode = (a inside {FA_SNP_INV_E, FA_SNP_INV_M}) ? SNP_INV :
          (a == FA_SNP_CUR) ? SNP_CUR : SNP_DATA;
      a_sid = push_snoop(opcode, x, t);
    end else begin
      lop_kind_e kind = (a inside {FA_MISS_INVALID, FA_MISS_CLEAN, FA_MISS_DIRTY, FA_READ_HIT}) ? LOP_READ :
          (a inside {FA_STRONG_M, FA_STRONG_E}) ? LOP_WR_STRONG : LOP_WR_OWN;
      a_id = push_op(0, kind, x, 1'b1, t);
    end
    case (bop)
      FB_READ_SAME: b_id = push_op(1, LOP_READ, x, 1'b0, t + offset);
      FB_READ_OTHER: b_id = push_op(1, LOP_READ, other, 1'b0, t + offset);
      FB_READ_NEW: b_id = push_op(1, LOP_READ, fresh, 1'b0, t + offset);
      FB_OWN_OTHER: b_id = push_op(1, LOP_WR_OWN, other, 1'b1, t + offset);
      FB_OWN_NEW: b_id = push_op(1, LOP_WR_OWN, fresh, 1'b1, t + offset);
      FB_STRONG_OTHER: b_id = push_op(1, LOP_WR_STRONG, other, 1'b1, t + offset);
      FB_WEAK_NEW: b_id = push_op(1, LOP_WR_WEAK, fresh, 1'b1, t + offset);
      FB_SNP_INV_SAME: b_sid = push_snoop(SNP_INV, follow_is_snoop(a) ? other : x, t + offset);
      default: b_sid = push_snoop(SNP_DATA, other, t + offset);
    endcase
    // B may reuse the install's read tracker, so the install cycle is taken as soon as it is known
    a_entry = -1;
    if (a_rt >= 0) begin
      int start = cycle;
      while (rts[b][a_rt].install_cycle < 0 && cycle - start < 400) tick(1);
      a_entry = rts[b][a_rt].install_cycle;
    end
    wait_quiet(4000, "s3 follow");
    go_override.delete(x);

    if (a_rt < 0) a_entry = (a_id >= 0) ? ops[a_id].entry : snoops[a_sid].entry;
    b_entry = (b_id >= 0) ? ops[b_id].entry : snoops[b_sid].entry;
    if (a_entry >= 0 && b_entry >= 0) gap = b_entry - a_entry;
    late_a = (a_entry >= 0) ? a_entry - t : 0;
    late_b = (b_entry >= 0) ? b_entry - (t + offset) : 0;

    // PROBE
    // Every line the model holds valid in the set is read, so a state or tag that the array got wrong shows as a
    // miss or a wrong way here.
    for (int w = 0; w < NumWays; w++) begin
      if (is_valid_state(cache_state[b][set][w]))
        void'(push_op(w % NumPorts, LOP_READ, cache_line[b][set][w], 1'b0, 0));
    end
    wait_quiet(4000, "s3 follow probe");
  endtask

  // A miss writes its tag row from the write stage, four cycles after its S0 entry, and S0 issues no tag read to that
  // half then, so no op of the set enters at distance 4. A write that claims the bank's write entry waits for the
  // refill, which comes after the refill of an entry that A claimed or took for its victim, so it may not follow A at
  // every distance. Only these two rules excuse a distance, the first only when the offers were seen to straddle it.
  task automatic test_s3_follow(follow_first_e firsts[$]);
    plru_exact = 1'b1;
    go_lat_min = 4;
    go_lat_max = 12;
    foreach (firsts[i]) begin
      follow_first_e a = firsts[i];
      bit a_tag = a inside {FA_MISS_INVALID, FA_MISS_CLEAN, FA_MISS_DIRTY};
      bit a_claims = a inside {FA_STRONG_M, FA_STRONG_E};
      for (int k = 0; k < 9; k++) begin
        follow_next_e bop = follow_next_e'(k);
        bit b_claims = bop inside {FB_STRONG_OTHER, FB_WEAK_NEW};
        for (int d = 1; d <= 5; d++) begin
          int gap = -100;
          int late_a = 0;
          int late_b = 0;
          int offset = d;
          bit below = 1'b0;
          bit above = 1'b0;
          for (int tries = 0; tries < 5 && gap != d && !(a_tag && d == 4 && below && above); tries++) begin
            follow_round_run(a, bop, offset, gap, late_a, late_b);
            if (gap > -100 && gap < d) below = 1'b1;
            if (gap > d) above = 1'b1;
            offset = d + late_a - late_b;
          end
          if (gap == d) note_covered($sformatf("%s then %s at %0d", a.name(), bop.name(), d));
          else if ((a_tag && d == 4 && below && above) || ((a_claims || a_tag) && b_claims))
            note_covered($sformatf("%s then %s not issued %0d cycles apart", a.name(), bop.name(), d));
          else
            err($sformatf("s3 follow: %s then %s never entered %0d cycles apart (last %0d)", a.name(), bop.name(),
                          d, gap));
        end
      end
    end
    plru_exact = 1'b0;
  endtask

  // SNOOP BEHIND ALLOCATIONS OF ITS TAG HALF
  // Four read misses of four even sets of one bank, each allocating a way, reach S0 on consecutive cycles from four
  // ports, and a SnpInv of a cached line in a fifth even set is offered from the cycle after the last, or one to
  // three cycles earlier. Each allocation writes the even tag half from the write stage, so the snoop may wait for
  // the half, and the specification allows it three cycles of that. The snoop's S0 entry is checked against the
  // cycle it was offered, and the bank's checker counts the waits as well.
  task automatic test_snoop_tag_half();
    int b = 2;
    int seen = 0;
    for (int k = 0; k < 8; k++) begin
      line_addr_t target = line_of(bank_t'(b), set_t'(2 * (40 + k)), tag_t'('h900 + k));
      line_addr_t lines[$];
      line_state_e states[$];
      int ids[4];
      int sid;
      int t;
      int offer;
      lines.push_back(target);
      states.push_back(LINE_E);
      establish(lines, states);
      wait_quiet(2000, "snoop tag half setup");
      t = cycle + 8;
      for (int p = 0; p < 4; p++)
        ids[p] = push_op(p, LOP_READ, line_of(bank_t'(b), set_t'(2 * (50 + 4 * k + p)), tag_t'('h980 + k)), 1'b0, t);
      offer = t + 4 - (k % 4);
      sid = push_snoop(SNP_INV, target, offer);
      wait_answered(sid, 400);
      wait_quiet(4000, "snoop tag half");
      if (!snoops[sid].answered) continue;
      if (snoops[sid].entry - offer > 3)
        err($sformatf("snoop tag half: snoop offered at %0d entered S0 at %0d, more than three cycles later", offer,
                      snoops[sid].entry));
      if (snoops[sid].entry > offer) seen++;
    end
    if (seen == 0) err("snoop tag half: no snoop waited for its tag half");
    else note_covered("snoop waits for its tag half");
  endtask

  // CTRL CHANGES UNDER A MISS STREAM
  // Reads and ownership writes of 40 lines in four sets of one bank keep taking clean and dirty victims while
  // RD_SHARED and CLEAN_VICTIM change every one to three cycles, the reserved policy value included. The model
  // checks each decision against the register value of its S3 cycle, so an op that mixed an older value into its
  // read opcode or its victim message fails.
  task automatic test_ctrl_flips();
    int b = int'(seed % NumBanks);
    int made = 0;
    int next_change = cycle;
    line_addr_t lines[40];
    go_i_pct = 5;
    go_lat_min = 4;
    go_lat_max = 40;
    dq_delay_max = 4;
    wt_issue_max = 10;
    wt_pull_max = 20;
    for (int i = 0; i < 40; i++) begin
      lines[i] = line_of(bank_t'(b), set_t'((seed * 11 + i % 4) % SetsPerBank), tag_t'('h300 + i));
    end

    while (made < 600) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (port_q[p].size() < 3 && free_wbuf_count(p) > 2 && made < 600) begin
          lop_kind_e kind = (rnd(100) < 65) ? LOP_READ : LOP_WR_OWN;
          void'(push_op(p, kind, lines[rnd(40)], rnd(2) == 1, 0));
          made++;
        end
      end
      if (cycle >= next_change) begin
        ctrl.rd_shared = rnd(2) == 1;
        ctrl.clean_policy = clean_policy_e'(rnd(4));
        next_change = cycle + rnd_range(1, 3);
      end
      tick(1);
    end
    wait_quiet(30000, "ctrl flips");
    ctrl.rd_shared = 1'b0;
    ctrl.clean_policy = CLEAN_SILENT;
  endtask

  // TEST SELECTION
  initial begin
    @(posedge clk);
    while (!running || sweeping) tick(1);
    tick(4);
    case (test_name)
      "r1_replay_full": test_r1_replay_full();
      "r2_retire_window_read_s1": test_r2_window(1'b0, 1);
      "r2_retire_window_read_s2": test_r2_window(1'b0, 2);
      "r2_retire_window_read_s3": test_r2_window(1'b0, 3);
      "r2_retire_window_snoop_s1": test_r2_window(1'b1, 1);
      "r2_retire_window_snoop_s2": test_r2_window(1'b1, 2);
      "r2_retire_window_snoop_s3": test_r2_window(1'b1, 3);
      "set_hazard_one_set": test_set_hazard_one_set();
      "r14_snoop_behind_install": test_r14_behind_install(1'b1);
      "r14_read_behind_install": test_r14_behind_install(1'b0);
      "r15_own_write_victim": test_r15_own_write_victim();
      "snoop_rows": test_snoop_rows();
      "hit_under_miss": test_hit_under_miss();
      "parked_chain_order": test_parked_chain_order();
      "sweep_lost_lines": test_sweep_lost_lines();
      "r14_read_behind_replay": test_r14_behind_replay();
      "r15_snoop_own_write": test_r15_snoop_own_write();
      "r15_read_around_snoop": test_r15_snoop_change(1'b0);
      "r15_snoop_around_snoop": test_r15_snoop_change(1'b1);
      "alloc_hold_read": test_alloc_hold_wake(1'b0);
      "alloc_hold_upgrade": test_alloc_hold_wake(1'b1);
      "alloc_four_banks": test_alloc_four_banks();
      "weak_caps": test_weak_caps();
      "r31_weak_stream": test_r31_weak_stream();
      "r29_flush_held": test_r29_flush_held();
      "r30_idle_timeout": test_r30_idle_timeout();
      "snoop_tag_half": test_snoop_tag_half();
      "ctrl_flips": test_ctrl_flips();
      "s3_follow_miss": test_s3_follow('{FA_MISS_INVALID, FA_MISS_CLEAN});
      "s3_follow_miss_dirty": test_s3_follow('{FA_MISS_DIRTY, FA_READ_HIT});
      "s3_follow_own": test_s3_follow('{FA_OWN_E, FA_OWN_M, FA_UPGRADE_S});
      "s3_follow_strong": test_s3_follow('{FA_STRONG_M});
      "s3_follow_strong_clean": test_s3_follow('{FA_STRONG_E});
      "s3_follow_install": test_s3_follow('{FA_INSTALL_M, FA_INSTALL_E});
      "s3_follow_install_clean": test_s3_follow('{FA_INSTALL_S, FA_INSTALL_I});
      "s3_follow_snoop": test_s3_follow('{FA_SNP_INV_E, FA_SNP_DATA_M, FA_SNP_INV_M});
      "s3_follow_snoop_clean": test_s3_follow('{FA_SNP_DATA_E, FA_SNP_CUR});
      default: begin
        err($sformatf("unknown test %s", test_name));
        report();
      end
    endcase
    finish_test();
  end
