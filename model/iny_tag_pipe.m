-- Cycle model of one tag bank: one set of two ways, S0 arbitration, S1..S3 and the write stage with same-set
-- forwarding, trackers, replay buffer and H2D Rsp apply.

const
  NRB: 2;                 -- replay buffer entries
  NAP: 1;                 -- H2D Rsp accepted, not yet applied
  NSNP: 1;                -- snoop trackers
  LAPPLY: 1;              -- cycles from H2D Rsp accept to apply
  FIX_R1: true;           -- replay admission counts AXI ops in S1..S3
  FIX_R2: true;           -- retired write trackers dropped from carried CAM hits
  FIX_R3: true;           -- bounded Rsp apply, snoop waits for older Rsp
  FIX_R4: true;           -- snoop cancels an unissued evict
  FIX_R4_CYCLE: true;     -- snoop S3 blocks issue and pull commit of its tracker
  FIX_R14: true;          -- read-tracker retire and replay-entry free forwarded
  FIX_R15: true;          -- write-stage writes held one cycle for the op read on their edge
  FIX_S2_ISSUE: true;     -- evict issue in the S2 cycle corrects the flags S2 read
  FIX_S2_LEFT: true;      -- data taken by the older snoop forwarded to the flags S2 read
  FIX_S2_GO: true;        -- GO applied in the S2 cycle corrects the flags S2 read
  EXACT: true;            -- S3 checks the corrected flags against the trackers
  LIVE: false;            -- check the liveness property (run on two lines)

type
  Line: scalarset(3);
  Way: 0..1;
  St: enum {I, S, E, M, P};
  Kind: enum {RD, WR, SNP, INS};
  NewOp: enum {NNONE, NRD, NWR};
  Issue: enum {INONE, IWT};
  Wait: enum {WNONE, WRT, WW, WENT, WVR};
  SnpSt: enum {SFREE, SWAIT, SPIPE, SPARK};
  RbIdx: 0..NRB-1;
  ApIdx: 0..NAP-1;
  SnpIdx: 0..NSNP-1;

  WayRec: record
    tag: Line;            -- undefined while the way is I
    st: St;
  end;
  Row: array[Way] of WayRec;

  Stage: record
    kind: Kind;
    l: Line;
    rbe: RbIdx;           -- replay entry held
    sn: SnpIdx;           -- snoop tracker, SNP only
    row: Row;             -- set row read in S0, then forwarded
    plru: Way;
    mw: boolean;          -- write tracker hit in S1
    mr: boolean;          -- read tracker hit in S1
    drop: boolean;        -- hit write tracker retired in flight
    issued: boolean;      -- write tracker flags read in S2, S3 only
    left: boolean;
    rbusy: boolean;       -- read tracker flags read in S2, S3 only
    rgo: boolean;
    pk: boolean;          -- older parked op of the line, found in S1
    pke: RbIdx;
  end;

  RbEntry: record
    valid: boolean;
    l: Line;
    wait: Wait;
    went: RbIdx;          -- entry waited on, with WENT
    inflight: boolean;
    tail: boolean;        -- youngest parked op of its line
  end;

  ReadTrk: record
    busy: boolean;
    l: Line;
    w: Way;
    issued: boolean;
    go: St;               -- undefined until the GO is applied
    ins: boolean;         -- install in the pipe
  end;

  WriteTrk: record
    busy: boolean;
    l: Line;              -- DirtyEvict only
    issued: boolean;
    left: boolean;
  end;

  Snoop: record
    state: SnpSt;
    l: Line;
    mustsee: boolean;     -- a GO sent before it is not applied yet
  end;

  ApEntry: record
    pull: boolean;        -- GO_WritePull, else GO
    go: St;
    age: 0..LAPPLY;
    older: array[SnpIdx] of boolean;  -- accepted no later than the snoop
  end;

var
  ways: Row;              -- the set as S3 has decided it
  plru: Way;              -- next victim
  arr: Row;               -- the set in the arrays, written by the write stage
  arrplru: Way;
  wv: boolean;            -- write stage holds a row for the arrays
  wrow: Row;
  wplru: Way;
  s0: Stage;              -- picked in S0, empty between cycles
  s1: Stage;
  s2: Stage;
  s3: Stage;
  rb: array[RbIdx] of RbEntry;
  rt: ReadTrk;
  wt: WriteTrk;
  held: boolean;          -- victim register holds the write tracker
  snp: array[SnpIdx] of Snoop;
  ap: array[ApIdx] of ApEntry;
  apn: 0..NAP;
  rspin: boolean;         -- an H2D Rsp was accepted this cycle
  issuereg: boolean;      -- the evict was issued last cycle
  goreg: boolean;         -- the GO was applied last cycle
  pullowed: boolean;      -- the host holds the issued evict and owes its GO_WritePull
  owed: array[Line] of boolean;

-- HELPERS

function LineSt(l: Line): St;
begin
  for w: Way do
    if ways[w].st != I then
      if ways[w].tag = l then return ways[w].st; endif;
    endif;
  endfor;
  return I;
end;

function RowSt(r: Row; l: Line): St;
begin
  for w: Way do
    if r[w].st != I then
      if r[w].tag = l then return r[w].st; endif;
    endif;
  endfor;
  return I;
end;

function RowWay(r: Row; l: Line): Way;
var k: Way;
begin
  k := 0;
  for w: Way do
    if r[w].st != I then
      if r[w].tag = l then k := w; endif;
    endif;
  endfor;
  return k;
end;

-- new-op line is don't-care when no op comes
function FirstLine(): Line;
begin
  for l: Line do return l; endfor;
end;

function FreeCount(): 0..NRB;
var n: 0..NRB;
begin
  n := 0;
  for i: RbIdx do
    if !rb[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function NewAxi(o: Stage): boolean;
begin
  return !isundefined(o.kind) & (o.kind = RD | o.kind = WR) & isundefined(o.rbe);
end;

function AxiInFlight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if NewAxi(s1) then n := n + 1; endif;
  if NewAxi(s2) then n := n + 1; endif;
  if NewAxi(s3) then n := n + 1; endif;
  return n;
end;

function OlderRsp(k: SnpIdx): boolean;
begin
  for i: ApIdx do
    if i < apn & ap[i].older[k] then return true; endif;
  endfor;
  return false;
end;

function GoPending(): boolean;
begin
  for i: ApIdx do
    if i < apn & !ap[i].pull then return true; endif;
  endfor;
  return false;
end;

-- a pending GO that lets the device keep the line
function GoKeepPending(): boolean;
begin
  for i: ApIdx do
    if i < apn & !ap[i].pull then
      if ap[i].go != I then return true; endif;
    endif;
  endfor;
  return false;
end;

function PullPending(): boolean;
begin
  for i: ApIdx do
    if i < apn & ap[i].pull then return true; endif;
  endfor;
  return false;
end;

function SnoopOn(l: Line): boolean;
begin
  return exists k: SnpIdx do snp[k].state != SFREE & snp[k].l = l end;
end;

-- new snoops take the lowest free tracker
function FreeSnoop(): SnpIdx;
var k: SnpIdx;
begin
  k := NSNP - 1;
  for i: SnpIdx do
    if snp[NSNP - 1 - i].state = SFREE then k := NSNP - 1 - i; endif;
  endfor;
  return k;
end;

function HasParked(l: Line): boolean;
begin
  return exists i: RbIdx do rb[i].valid & rb[i].l = l end;
end;

function InstallReady(): boolean;
begin
  return rt.busy & !isundefined(rt.go) & !rt.ins;
end;

procedure PopAp(k: ApIdx);
begin
  for i: ApIdx do
    if i >= k & i + 1 < apn then ap[i] := ap[i+1]; endif;
  endfor;
  apn := apn - 1;
  undefine ap[apn];
end;

procedure Wake(w: Wait);
begin
  for i: RbIdx do
    if rb[i].valid then
      if rb[i].wait = w then rb[i].wait := WNONE; endif;
    endif;
  endfor;
end;

procedure FreeRb(k: RbIdx);
begin
  undefine rb[k];
  rb[k].valid := false;
  for i: RbIdx do
    if rb[i].valid then
      if rb[i].wait = WENT then
        if rb[i].went = k then rb[i].wait := WNONE; undefine rb[i].went; endif;
      endif;
    endif;
  endfor;
end;

function FreeEntry(): RbIdx;
var k: RbIdx;
begin
  k := NRB - 1;
  for i: RbIdx do
    if !rb[NRB - 1 - i].valid then k := NRB - 1 - i; endif;
  endfor;
  return k;
end;

procedure S1Read(var o: Stage);
begin
  o.mw := wt.busy & wt.l = o.l;
  o.mr := rt.busy & rt.l = o.l;
  o.drop := false;
  o.pk := false;
  undefine o.pke;
  if o.kind != SNP & o.kind != INS & isundefined(o.rbe) then
    for i: RbIdx do
      if rb[i].valid & rb[i].tail & rb[i].l = o.l then
        o.pk := true;
        o.pke := i;
      endif;
    endfor;
  endif;
end;

startstate
  for l: Line do
    owed[l] := false;
  endfor;
  for w: Way do
    undefine ways[w].tag;
    ways[w].st := I;
  endfor;
  plru := 0;
  arr := ways;
  arrplru := 0;
  wv := false;
  undefine wrow;
  wplru := 0;
  undefine s0;
  undefine s1;
  undefine s2;
  undefine s3;
  for i: RbIdx do
    undefine rb[i];
    rb[i].valid := false;
  endfor;
  undefine rt;
  rt.busy := false;
  undefine wt;
  wt.busy := false;
  held := false;
  for k: SnpIdx do
    undefine snp[k];
    snp[k].state := SFREE;
  endfor;
  undefine ap;
  apn := 0;
  rspin := false;
  issuereg := false;
  goreg := false;
  pullowed := false;
end;

-- HOST AND LINK INPUTS, BETWEEN CLOCK EDGES

ruleset l: Line do
  rule "snoop accepted"
    (exists k: SnpIdx do snp[k].state = SFREE end) & !(PullPending() & wt.busy & wt.l = l)
  ==>
  var k: SnpIdx;
  begin
    k := FreeSnoop();
    snp[k].state := SWAIT;
    snp[k].l := l;
    snp[k].mustsee := GoKeepPending() & rt.l = l;
    for i: ApIdx do
      if i < apn then ap[i].older[k] := true; endif;
    endfor;
  end;
end;

-- H2D Data is taken to arrive with the GO
ruleset g: St do
  rule "GO accepted"
    g = E & rt.busy & rt.issued & isundefined(rt.go) & !GoPending() & apn < NAP & !rspin
    & !SnoopOn(rt.l)
  ==>
    rspin := true;
    ap[apn].pull := false;
    ap[apn].go := g;
    ap[apn].age := 0;
    for k: SnpIdx do ap[apn].older[k] := false; endfor;
    apn := apn + 1;
  end;
end;

rule "GO_WritePull accepted"
  pullowed & apn < NAP & !SnoopOn(wt.l) & !rspin
==>
  pullowed := false;
  rspin := true;
  ap[apn].pull := true;
  undefine ap[apn].go;
  ap[apn].age := 0;
  for k: SnpIdx do ap[apn].older[k] := false; endfor;
  apn := apn + 1;
end;

-- CLOCK

ruleset nk: NewOp; nl: Line; iss: Issue; apc: 0..NAP do
  rule "cycle"
    (apc = NAP | apc < apn)
    -- bounded apply: an overdue Rsp must go this cycle
    & !(FIX_R3 & exists i: ApIdx do i < apn & ap[i].age = LAPPLY & i != apc end)
    & (iss = IWT -> (wt.busy & !wt.issued))
    & (nk = NNONE -> nl = FirstLine())
  ==>
  var
    o3: Stage;
    ort: ReadTrk; owt: WriteTrk;
    oheld: boolean;
    wret: boolean;           -- write tracker retires this cycle
    wiss: boolean;           -- evict issued this cycle
    goapplied: boolean;      -- GO applied this cycle
    snpleft: boolean;        -- snoop in S3 took the data of the write tracker
    cancel: boolean;
    s3w: boolean;            -- snoop in S3 matches the write tracker
    pick: 0..4;              -- 0 none, 1 snoop, 2 install, 3 replay, 4 new op
    rbi: RbIdx;
    sk: SnpIdx;              -- snoop picked
    gsel: St;
    found: St;
    hw: Way;
    vw: Way;
    pw: Wait;                -- wait of an op that parks
    wrote: boolean;          -- S3 wrote the set row
    rtnew: boolean;          -- read tracker allocated
    rtold: boolean;          -- read tracker retired by its install
    wtnew: boolean;          -- write tracker allocated
    parke: RbIdx;            -- entry a new op parked in
    parkl: boolean;
    freed: boolean;
    freee: RbIdx;
    ne: RbIdx;
  begin
    o3 := s3;
    ort := rt; owt := wt; oheld := held;
    wret := false; wiss := false; cancel := false;
    goapplied := false; snpleft := false;
    wrote := false; rtnew := false; rtold := false; wtnew := false;
    parkl := false; freed := false;
    undefine parke; undefine freee;
    s3w := !isundefined(o3.kind) & o3.kind = SNP & o3.mw;

    -- S0 ARBITRATION, FROM REGISTERED STATE
    -- Snoops go ahead of installs, except the install of the snoop's own line.
    pick := 0;
    undefine rbi;
    undefine sk;
    for k: SnpIdx do
      if pick = 0 & snp[k].state = SWAIT then
        if !(FIX_R3 & OlderRsp(k)) & !(InstallReady() & ort.l = snp[k].l) then
          pick := 1;
          sk := k;
        endif;
      endif;
    endfor;
    if pick = 0 & InstallReady() then
      pick := 2;
    elsif pick = 0 then
      for i: RbIdx do
        if pick = 0 & rb[i].valid then
          if rb[i].wait = WNONE & !rb[i].inflight then
            pick := 3;
            rbi := i;
          endif;
        endif;
      endfor;
      if pick = 0 & nk != NNONE then
        if (FIX_R1 & FreeCount() > AxiInFlight()) | (!FIX_R1 & FreeCount() > 0) then
          pick := 4;
        endif;
      endif;
    endif;

    -- S0 ISSUE AND ARRAY READ
    -- The row is read on the edge that ends this cycle, before S3's write on the same edge.
    switch pick
    case 1:
      s0.kind := SNP;
      s0.l := snp[sk].l;
      s0.sn := sk;
      snp[sk].state := SPIPE;
    case 2:
      s0.kind := INS;
      s0.l := ort.l;
      rt.ins := true;
    case 3:
      s0.l := rb[rbi].l;
      s0.kind := RD;
      s0.rbe := rbi;
      rb[rbi].inflight := true;
    case 4:
      if nk = NRD then s0.kind := RD; else s0.kind := WR; endif;
      s0.l := nl;
    endswitch;
    -- The arrays are read on the edge that ends the cycle, before the write stage's row lands.
    if pick != 0 then
      s0.row := arr;
      s0.plru := arrplru;
    endif;

    -- H2D RSP APPLY
    if apc < apn then
      if ap[apc].pull then
        if !(FIX_R4_CYCLE & s3w) then
          -- pull commit, Bogus is the data-left flag
          if !owt.left then
            assert owed[owt.l] "dirty data sent twice";
            owed[owt.l] := false;
          endif;
          wret := true;
          PopAp(apc);
        endif;
      else
        rt.go := ap[apc].go;
        goapplied := true;
        for k: SnpIdx do
          if snp[k].state != SFREE & snp[k].l = rt.l then snp[k].mustsee := false; endif;
        endfor;
        PopAp(apc);
      endif;
    endif;

    -- D2H REQ ISSUE
    if iss = IWT & !(FIX_R4_CYCLE & s3w) then
      assert !owt.left "evict issued for a line already given up";
      wt.issued := true;
      wiss := true;
      pullowed := true;
    endif;

    -- wake reads the registered replay buffer, so not an entry parked in this cycle
    if wret then Wake(WW); endif;
    if oheld then Wake(WVR); endif;

    -- S2 FLAG READ
    -- Read by the match registered at the start of S2, before this cycle's S3 forwards.
    if !isundefined(s2.kind) then
      if s2.mw & owt.busy then
        s2.issued := owt.issued;
        s2.left := owt.left;
      endif;
      if s2.mr then
        s2.rbusy := ort.busy;
        s2.rgo := ort.busy & !isundefined(ort.go);
      endif;
    endif;

    -- S3 FLAG CORRECTION
    -- Changes made on the edge between S2 and S3 come as registered indexes.
    if !isundefined(o3.kind) then
      if o3.mw & !o3.drop & FIX_S2_ISSUE & issuereg then o3.issued := true; endif;
      if o3.mr & FIX_S2_GO & goreg then o3.rgo := true; endif;
      if EXACT & o3.mw & !o3.drop then
        assert owt.busy & owt.l = o3.l & o3.issued = owt.issued & o3.left = owt.left
          "corrected write flags differ from the tracker";
      endif;
      if EXACT & o3.mr then
        assert o3.rbusy = ort.busy & (ort.busy -> ort.l = o3.l & o3.rgo = !isundefined(ort.go))
          "corrected read flags differ from the tracker";
      endif;
    endif;

    -- S3 DECISION
    if !isundefined(o3.kind) then
      found := RowSt(o3.row, o3.l);
      hw := RowWay(o3.row, o3.l);
      switch o3.kind
      case RD, WR:
        -- an op behind an older parked op of its line keeps its place
        undefine pw;
        if isundefined(o3.rbe) & o3.pk then
          pw := WENT;
        elsif FIX_R2 & o3.mw & (o3.drop | wret) then
          pw := WNONE;
        elsif o3.mw then
          pw := WW;
        elsif o3.mr then
          pw := WRT;
        else
          assert found != P "fill pending without a tracker";
          if found != I then
            -- hit
            plru := 1 - hw;
            if o3.kind = WR & (found = E | found = M) then
              assert ways[hw].st = found "hit state is stale";
              ways[hw].st := M;
              owed[o3.l] := true;
            endif;
            wrote := true;
          elsif ort.busy then
            pw := WRT;
          else
            -- miss: first invalid way, else the pseudo-LRU way
            if o3.row[0].st = I then
              vw := 0;
            elsif o3.row[1].st = I then
              vw := 1;
            elsif o3.row[o3.plru].st != P then
              vw := o3.plru;
            else
              vw := 1 - o3.plru;
            endif;
            assert o3.row[vw].st != P "no victim without a busy read tracker";
            -- the evict takes the tracker only from the victim register, never in the cycle it is refilled
            if o3.row[vw].st = M & !oheld then
              pw := WVR;
            else
              assert ways[vw].st = o3.row[vw].st "victim state is stale";
              if o3.row[vw].st = M then
                assert !owt.busy "victim register holds a busy tracker";
                held := false;
                wt.busy := true;
                wt.l := o3.row[vw].tag;
                wt.issued := false;
                wt.left := false;
                wtnew := true;
              endif;
              ways[vw].tag := o3.l;
              ways[vw].st := P;
              plru := 1 - vw;
              wrote := true;
              rt.busy := true;
              rt.l := o3.l;
              rt.w := vw;
              -- the read request goes out at once, the evict when the scheduler takes it
              rt.issued := true;
              undefine rt.go;
              rt.ins := false;
              rtnew := true;
            endif;
          endif;
        endif;

        if isundefined(pw) then
          assert !(isundefined(o3.rbe) & HasParked(o3.l)) "op passed an older op of its line";
          if !isundefined(o3.rbe) then
            freed := true;
            freee := o3.rbe;
            FreeRb(o3.rbe);
          endif;
        else
          assert pw != WRT | rt.busy "parked on a free read tracker";
          assert pw != WW | wt.busy "parked on a free write tracker";
          if isundefined(o3.rbe) then
            assert pw = WENT | !HasParked(o3.l) "op passed an older op of its line";
            ne := FreeEntry();
            assert !rb[ne].valid "replay buffer overflow";
            rb[ne].valid := true;
            rb[ne].l := o3.l;
            rb[ne].inflight := false;
            rb[ne].wait := pw;
            rb[ne].tail := true;
            if pw = WENT then
              assert rb[o3.pke].valid "parked behind a free replay entry";
              rb[ne].went := o3.pke;
              rb[o3.pke].tail := false;
            endif;
            parkl := true;
            parke := ne;
          else
            rb[o3.rbe].inflight := false;
            rb[o3.rbe].wait := pw;
          endif;
        endif;
      case INS:
        gsel := ort.go;
        if gsel = I then
          undefine ways[ort.w].tag;
        endif;
        ways[ort.w].st := gsel;
        wrote := true;
        if gsel = M then owed[o3.l] := true; endif;
        undefine rt;
        rt.busy := false;
        rtold := true;
        Wake(WRT);
        for k: SnpIdx do
          if snp[k].state = SPARK then snp[k].state := SWAIT; endif;
        endfor;
      case SNP:
        if FIX_R2 & o3.mw & (o3.drop | wret) then
          snp[o3.sn].state := SWAIT;
        elsif o3.mw then
          assert owt.busy & owt.l = o3.l "snoop uses a retired or reused tracker";
          if FIX_R4 & !o3.issued then
            -- cancel: data leaves with RspIFwdM, no Evict
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
            cancel := true;
            assert !wiss "evict issued and cancelled in one cycle";
          elsif !o3.left then
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
            wt.left := true;
            snpleft := true;
          endif;
          snp[o3.sn].state := SFREE;
        elsif o3.mr & (!o3.rbusy | o3.rgo) then
          assert ort.busy "snoop parked on a free read tracker";
          snp[o3.sn].state := SPARK;
        else
          assert !snp[o3.sn].mustsee "snoop passed a GO sent before it";
          if found = M then
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
          endif;
          if found != P & found != I then
            assert ways[hw].st = found "snoop state is stale";
            undefine ways[hw].tag;
            ways[hw].st := I;
            wrote := true;
          endif;
          snp[o3.sn].state := SFREE;
        endif;
        if snp[o3.sn].state = SFREE then undefine snp[o3.sn]; snp[o3.sn].state := SFREE; endif;
      endswitch;
    endif;

    -- WRITE TRACKER RETIRE
    if wret | cancel then
      assert !(wret & cancel) "pull and cancel in one cycle";
      undefine wt;
      wt.busy := false;
      if cancel then Wake(WW); endif;
      if FIX_R2 then
        if !isundefined(s1.kind) & s1.mw then s1.drop := true; endif;
        if !isundefined(s2.kind) & s2.mw then s2.drop := true; endif;
      endif;
    endif;

    -- VICTIM REGISTER REFILL
    -- A tracker free at the start of the cycle is loaded on its edge, so one retired in c is taken from c + 2.
    if !owt.busy & !oheld & !wtnew then held := true; endif;

    -- FORWARDING
    -- Younger ops of the set take the row S3 wrote: the op in S2 through the outcome selects, the ops in S1 and S0
    -- from the write stage in their next stage. Without an S3 write, the op read on this edge gets the write
    -- stage's row from the holding register.
    if wrote then
      if !isundefined(s2.kind) then s2.row := ways; s2.plru := plru; endif;
      if !isundefined(s1.kind) then s1.row := ways; s1.plru := plru; endif;
      if pick != 0 then s0.row := ways; s0.plru := plru; endif;
    elsif FIX_R15 & wv & pick != 0 then
      s0.row := wrow;
      s0.plru := wplru;
    endif;

    -- WRITE STAGE
    if wv then
      arr := wrow;
      arrplru := wplru;
    endif;
    wv := wrote;
    if wrote then
      wrow := ways;
      wplru := plru;
    else
      undefine wrow;
      wplru := 0;
    endif;
    -- Ops in S1 and S2 looked their trackers up before this decision. The op in S0 looks them up next cycle.
    if !isundefined(o3.kind) then
      if rtnew then
        if !isundefined(s2.kind) & s2.l = rt.l then
          s2.mr := true;
          s2.rbusy := true;
          s2.rgo := false;
        endif;
        if !isundefined(s1.kind) & s1.l = rt.l then s1.mr := true; endif;
      endif;
      if rtold & FIX_R14 then
        if !isundefined(s2.kind) & s2.l = o3.l then
          s2.mr := false;
          undefine s2.rbusy;
          undefine s2.rgo;
        endif;
        if !isundefined(s1.kind) & s1.l = o3.l then s1.mr := false; endif;
      endif;
      if wtnew then
        if !isundefined(s2.kind) & s2.l = wt.l then
          s2.mw := true;
          s2.drop := false;
          s2.issued := false;
          s2.left := false;
        endif;
        if !isundefined(s1.kind) & s1.l = wt.l then s1.mw := true; s1.drop := false; endif;
      endif;
      if snpleft & FIX_S2_LEFT then
        if !isundefined(s2.kind) & s2.mw then s2.left := true; endif;
      endif;
      if parkl then
        if NewAxi(s2) & s2.l = o3.l then s2.pk := true; s2.pke := parke; endif;
        if NewAxi(s1) & s1.l = o3.l then s1.pk := true; s1.pke := parke; endif;
      endif;
      if freed & FIX_R14 then
        if NewAxi(s2) & s2.pk then
          if s2.pke = freee then s2.pk := false; undefine s2.pke; endif;
        endif;
        if NewAxi(s1) & s1.pk then
          if s1.pke = freee then s1.pk := false; undefine s1.pke; endif;
        endif;
      endif;
    endif;

    -- ADVANCE
    s3 := s2;
    s2 := s1;
    s1 := s0;
    undefine s0;
    if pick != 0 then S1Read(s1); endif;

    -- CHANGE INDEXES
    issuereg := wiss;
    goreg := goapplied;

    -- RSP AGE
    rspin := false;
    if FIX_R3 then
      for i: ApIdx do
        if i < apn & ap[i].age < LAPPLY then ap[i].age := ap[i].age + 1; endif;
      endfor;
    endif;
  end;
end;

-- PROPERTIES

invariant "parked on a busy tracker or entry"
  (forall i: RbIdx do
     rb[i].valid -> ((rb[i].wait = WRT -> rt.busy) & (rb[i].wait = WW -> wt.busy)
                     & (rb[i].wait = WENT -> rb[rb[i].went].valid))
   end)
  & (forall k: SnpIdx do snp[k].state = SPARK -> rt.busy end);

invariant "held tracker is free"
  held -> !wt.busy;

invariant "issued evict keeps its tracker"
  pullowed -> (wt.busy & wt.issued);

invariant "dirty data not lost"
  forall l: Line do
    owed[l] -> (LineSt(l) = M | (wt.busy & wt.l = l & !wt.left))
  end;

invariant "modified line owes data"
  forall l: Line do
    LineSt(l) = M -> owed[l]
  end;

invariant "one way per line"
  forall l: Line do
    !(ways[0].st != I & ways[1].st != I & ways[0].tag = l & ways[1].tag = l)
  end;

liveness "quiescent"
  !LIVE | isundefined(s1.kind) & isundefined(s2.kind) & isundefined(s3.kind)
  & (forall i: RbIdx do !rb[i].valid end)
  & !rt.busy & !wt.busy & (forall k: SnpIdx do snp[k].state = SFREE end) & apn = 0;
