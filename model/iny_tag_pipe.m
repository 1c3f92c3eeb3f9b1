-- Cycle model of one tag bank: S0 arbitration, S1..S3, trackers, replay buffer and H2D Rsp apply.

const
  NRB: 2;                 -- replay buffer entries
  NAP: 2;                 -- H2D Rsp accepted, not yet applied
  LAPPLY: 2;              -- cycles from H2D Rsp accept to apply
  FIX_R1: true;           -- replay admission counts AXI ops in S1..S3
  FIX_R2: true;           -- retired trackers dropped from carried CAM hits
  FIX_R3: true;           -- bounded Rsp apply, snoop waits for older Rsp
  FIX_R4: true;           -- snoop cancels an unissued evict
  FIX_R4_CYCLE: true;     -- snoop S3 blocks issue and pull commit of its tracker

type
  Line: scalarset(2);     -- one line per set
  St: enum {I, S, E, M, P};
  Kind: enum {RD, EV, SNP, INS};
  NewOp: enum {NNONE, NRD, NEV};
  Issue: enum {INONE, IRT, IWT};
  Wait: enum {WNONE, WRT, WW};
  SnpSt: enum {SFREE, SWAIT, SPIPE, SPARK};
  RbIdx: 0..NRB-1;
  ApIdx: 0..NAP-1;

  Stage: record
    kind: Kind;
    l: Line;
    rbe: RbIdx;           -- replay entry held
    st: St;               -- state read in S1
    mw: boolean;          -- write tracker hit in S1
    mr: boolean;          -- read tracker hit in S1
    drop: boolean;        -- hit tracker retired in flight
  end;

  RbEntry: record
    l: Line;
    wait: Wait;
    inflight: boolean;
  end;

  ReadTrk: record
    busy: boolean;
    l: Line;
    issued: boolean;
    go: St;               -- undefined until the GO is applied
    data: boolean;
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
    older: boolean;       -- accepted no later than the snoop
  end;

var
  st: array[Line] of St;
  s0: Stage;              -- picked in S0, empty between cycles
  s1: Stage;
  s2: Stage;
  s3: Stage;
  rb: array[RbIdx] of RbEntry;
  rbn: 0..NRB;
  rt: ReadTrk;
  wt: WriteTrk;
  snp: Snoop;
  ap: array[ApIdx] of ApEntry;
  apn: 0..NAP;
  rr: boolean;            -- snoop and install round robin
  rspin: boolean;         -- an H2D Rsp was accepted this cycle
  owed: array[Line] of boolean;

-- HELPERS

function Hazard(l: Line): boolean;
begin
  return (!isundefined(s1.kind) & s1.l = l) | (!isundefined(s2.kind) & s2.l = l)
         | (!isundefined(s3.kind) & s3.l = l);
end;

function AxiInFlight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if !isundefined(s1.kind) & s1.kind = RD then n := n + 1; endif;
  if !isundefined(s2.kind) & s2.kind = RD then n := n + 1; endif;
  if !isundefined(s3.kind) & s3.kind = RD then n := n + 1; endif;
  return n;
end;

function OlderRsp(): boolean;
begin
  for i: ApIdx do
    if i < apn & ap[i].older then return true; endif;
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
  return snp.state != SFREE & snp.l = l;
end;

procedure PopAp(k: ApIdx);
begin
  for i: ApIdx do
    if i >= k & i + 1 < apn then ap[i] := ap[i+1]; endif;
  endfor;
  apn := apn - 1;
  undefine ap[apn];
end;

procedure PopRb(k: RbIdx);
begin
  for i: RbIdx do
    if i >= k & i + 1 < rbn then rb[i] := rb[i+1]; endif;
  endfor;
  rbn := rbn - 1;
  undefine rb[rbn];
  if !isundefined(s0.rbe) then if s0.rbe > k then s0.rbe := s0.rbe - 1; endif; endif;
  if !isundefined(s1.rbe) then if s1.rbe > k then s1.rbe := s1.rbe - 1; endif; endif;
  if !isundefined(s2.rbe) then if s2.rbe > k then s2.rbe := s2.rbe - 1; endif; endif;
end;

procedure Wake(w: Wait);
begin
  for i: RbIdx do
    if i < rbn then
      if rb[i].wait = w then rb[i].wait := WNONE; endif;
    endif;
  endfor;
end;

-- S3 parks or replays a read, reusing its entry
procedure Park(var o: Stage; w: Wait);
begin
  if isundefined(o.rbe) then
    assert rbn < NRB "replay buffer overflow";
    rb[rbn].l := o.l;
    rb[rbn].wait := w;
    rb[rbn].inflight := false;
    rbn := rbn + 1;
  else
    rb[o.rbe].wait := w;
    rb[o.rbe].inflight := false;
  endif;
end;

-- wait of the youngest entry already parked on the line
function HasParked(l: Line): boolean;
begin
  return exists i: RbIdx do i < rbn & rb[i].l = l end;
end;

function ParkedOn(l: Line): Wait;
var w: Wait;
begin
  w := WNONE;
  for i: RbIdx do
    if i < rbn & rb[i].l = l then w := rb[i].wait; endif;
  endfor;
  return w;
end;

function OlderOnLine(k: RbIdx): boolean;
begin
  for i: RbIdx do
    if i < k & rb[i].l = rb[k].l then return true; endif;
  endfor;
  return false;
end;

procedure S1Read(var o: Stage);
begin
  o.st := st[o.l];
  o.mw := wt.busy & wt.l = o.l;
  o.mr := rt.busy & rt.l = o.l;
  o.drop := false;
end;

startstate
  for l: Line do
    st[l] := I;
    owed[l] := false;
  endfor;
  undefine s0;
  undefine s1;
  undefine s2;
  undefine s3;
  undefine rb;
  rbn := 0;
  undefine rt;
  rt.busy := false;
  undefine wt;
  wt.busy := false;
  undefine snp;
  snp.state := SFREE;
  undefine ap;
  apn := 0;
  rr := false;
  rspin := false;
end;

-- HOST AND LINK INPUTS, BETWEEN CLOCK EDGES

ruleset l: Line do
  rule "snoop accepted"
    snp.state = SFREE & !(PullPending() & wt.busy & wt.l = l)
  ==>
    snp.state := SWAIT;
    snp.l := l;
    snp.mustsee := GoKeepPending() & rt.l = l;
    for i: ApIdx do
      if i < apn then ap[i].older := true; endif;
    endfor;
  end;
end;

ruleset g: St do
  rule "GO accepted"
    g != P & rt.busy & rt.issued & isundefined(rt.go) & !GoPending() & apn < NAP & !rspin
    & !SnoopOn(rt.l)
  ==>
    rspin := true;
    ap[apn].pull := false;
    ap[apn].go := g;
    ap[apn].age := 0;
    ap[apn].older := false;
    apn := apn + 1;
  end;
end;

rule "GO_WritePull accepted"
  wt.busy & wt.issued & !PullPending() & apn < NAP & !SnoopOn(wt.l) & !rspin
==>
  rspin := true;
  ap[apn].pull := true;
  undefine ap[apn].go;
  ap[apn].age := 0;
  ap[apn].older := false;
  apn := apn + 1;
end;

rule "H2D Data accepted"
  rt.busy & rt.issued & !rt.data
==>
  rt.data := true;
end;

-- CLOCK

ruleset nk: NewOp; nl: Line; iss: Issue; apc: 0..NAP do
  rule "cycle"
    (apc = NAP | apc < apn)
    -- bounded apply: an overdue Rsp must go this cycle
    & !(FIX_R3 & exists i: ApIdx do i < apn & ap[i].age = LAPPLY & i != apc end)
    & (iss = IRT -> (rt.busy & !rt.issued))
    & (iss = IWT -> (wt.busy & !wt.issued))
  ==>
  var
    o3: Stage;
    ort: ReadTrk; owt: WriteTrk;
    wret: boolean;           -- write tracker retires this cycle
    wiss: boolean;           -- evict issued this cycle
    cancel: boolean;
    s3w: boolean;            -- snoop in S3 matches the write tracker
    pick: 0..4;              -- 0 none, 1 snoop, 2 install, 3 replay, 4 new op
    rbi: RbIdx;
    freen: 0..NRB;
    ok: boolean;
    gsel: St;
  begin
    o3 := s3;
    ort := rt; owt := wt;
    wret := false; wiss := false; cancel := false;
    s3w := !isundefined(o3.kind) & o3.kind = SNP & o3.mw;

    -- S0 ARBITRATION, FROM REGISTERED STATE
    pick := 0;
    undefine rbi;
    ok := snp.state = SWAIT & !Hazard(snp.l) & !(FIX_R3 & OlderRsp());
    if ok & (!rr | !(ort.busy & !isundefined(ort.go) & ort.data & !ort.ins & !Hazard(ort.l))) then
      pick := 1;
    elsif ort.busy & !isundefined(ort.go) & ort.data & !ort.ins & !Hazard(ort.l) then
      pick := 2;
    else
      for i: RbIdx do
        if pick = 0 & i < rbn then
          -- replays keep line order
          if rb[i].wait = WNONE & !rb[i].inflight & !Hazard(rb[i].l) & !OlderOnLine(i) then
            pick := 3;
            rbi := i;
          endif;
        endif;
      endfor;
      if pick = 0 & nk != NNONE & !Hazard(nl) then
        freen := NRB - rbn;
        if nk = NEV | (FIX_R1 & freen > AxiInFlight()) | (!FIX_R1 & freen > 0) then
          pick := 4;
        endif;
      endif;
    endif;

    -- S0 ISSUE
    switch pick
    case 1:
      s0.kind := SNP;
      s0.l := snp.l;
      snp.state := SPIPE;
      rr := true;
    case 2:
      s0.kind := INS;
      s0.l := ort.l;
      rt.ins := true;
      rr := false;
    case 3:
      s0.kind := RD;
      s0.l := rb[rbi].l;
      s0.rbe := rbi;
      rb[rbi].inflight := true;
    case 4:
      if nk = NRD then s0.kind := RD; else s0.kind := EV; endif;
      s0.l := nl;
    endswitch;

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
        if snp.state != SFREE & snp.l = rt.l then snp.mustsee := false; endif;
        PopAp(apc);
      endif;
    endif;

    -- D2H REQ ISSUE
    if iss = IRT then
      rt.issued := true;
    elsif iss = IWT & !(FIX_R4_CYCLE & s3w) then
      assert !owt.left "evict issued for a line already given up";
      wt.issued := true;
      wiss := true;
    endif;

    -- wake reads the registered replay buffer, so not an entry parked in this cycle
    if wret then Wake(WW); endif;

    -- S3 DECISION
    if !isundefined(o3.kind) then
      switch o3.kind
      case RD:
        if FIX_R2 & o3.mw & (o3.drop | wret) then
          Park(o3, WNONE);
        elsif o3.mw then
          Park(o3, WW);
        elsif o3.mr then
          Park(o3, WRT);
        else
          -- a new op parks behind ops parked on its line
          if isundefined(o3.rbe) & HasParked(o3.l) then
            Park(o3, ParkedOn(o3.l));
          elsif o3.st = I & ort.busy then
            Park(o3, WRT);
          else
            assert o3.st != P "fill pending without a tracker";
            if o3.st = I then
              rt.busy := true;
              rt.l := o3.l;
              rt.issued := false;
              undefine rt.go;
              rt.data := false;
              rt.ins := false;
              st[o3.l] := P;
            endif;
            if !isundefined(o3.rbe) then PopRb(o3.rbe); endif;
          endif;
        endif;
      case EV:
        if o3.st = M & !o3.mw & !o3.mr & !owt.busy then
          wt.busy := true;
          wt.l := o3.l;
          wt.issued := false;
          wt.left := false;
          st[o3.l] := I;
        elsif (o3.st = E | o3.st = S) & !o3.mw & !o3.mr then
          st[o3.l] := I;
        endif;
      case INS:
        gsel := ort.go;
        st[o3.l] := gsel;
        if gsel = M then owed[o3.l] := true; endif;
        undefine rt;
        rt.busy := false;
        Wake(WRT);
        if snp.state = SPARK then snp.state := SWAIT; endif;
      case SNP:
        if FIX_R2 & o3.mw & (o3.drop | wret) then
          snp.state := SWAIT;
        elsif o3.mw then
          assert owt.busy & owt.l = o3.l "snoop uses a retired or reused tracker";
          if FIX_R4 & !owt.issued then
            -- cancel: data leaves with RspIFwdM, no Evict
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
            cancel := true;
            assert !wiss "evict issued and cancelled in one cycle";
          elsif !owt.left then
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
            wt.left := true;
          endif;
          snp.state := SFREE;
        elsif o3.mr & !isundefined(ort.go) then
          snp.state := SPARK;
        else
          assert !snp.mustsee "snoop passed a GO sent before it";
          if o3.st = M then
            assert owed[o3.l] "dirty data sent twice";
            owed[o3.l] := false;
          endif;
          if o3.st != P then st[o3.l] := I; endif;
          snp.state := SFREE;
        endif;
        if snp.state = SFREE then undefine snp; snp.state := SFREE; endif;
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

    -- ADVANCE
    s3 := s2;
    s2 := s1;
    s1 := s0;
    undefine s0;
    if pick != 0 then S1Read(s1); endif;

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

invariant "parked on a busy tracker"
  (forall i: RbIdx do
     i < rbn -> ((rb[i].wait = WRT -> rt.busy) & (rb[i].wait = WW -> wt.busy))
   end)
  & (snp.state = SPARK -> rt.busy);

invariant "dirty data not lost"
  forall l: Line do
    owed[l] -> (st[l] = M | (wt.busy & wt.l = l & !wt.left))
  end;

invariant "modified line owes data"
  forall l: Line do
    st[l] = M -> owed[l]
  end;

liveness "quiescent"
  isundefined(s1.kind) & isundefined(s2.kind) & isundefined(s3.kind) & rbn = 0
  & !rt.busy & !wt.busy & snp.state = SFREE & apn = 0;
