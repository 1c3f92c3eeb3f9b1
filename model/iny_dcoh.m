-- Message model of the device coherence agent and the host home on two lines.

const
  NE: 2;                  -- engines
  PORT_RULE: true;        -- no H2D Req ahead of an older H2D Rsp

type
  Line: scalarset(2);
  Ver: boolean;           -- copy holds the latest write
  CState: enum {CI, CS, CE, CM, CP};
  ReqOp: enum {RdShared, RdAny, RdOwn, RdOwnNoData, DirtyEvict, CleanEvict,
               CleanEvictNoData, WrInv, ItoMWr, WOWrInv, WOWrInvF};
  RspOp: enum {GO, WritePull, GO_WritePull, GO_WritePull_Drop,
               GO_ERR_WritePull, Fast_GO_WritePull, ExtCmp};
  GoSt: enum {GI, GS, GE, GM, GErr};
  SnpOp: enum {SnpData, SnpInv, SnpCur};
  SnpRsp: enum {RspIHitI, RspVHitV, RspIHitSE, RspSHitSE, RspSFwdM, RspIFwdM};
  SfSt: enum {SFI, SFS, SFE};
  HostOp: enum {HRead, HWrite};

  -- device write, read or evict tracker, one per line
  Trk: record
    op: ReqOp;
    eng: boolean;         -- an engine waits on it
    issued: boolean;
    hasgo: boolean;
    go: GoSt;
    hasdata: boolean;
    dver: Ver;            -- fill or evict data
    left: boolean;        -- data left by a snoop
    pulled: boolean;
    ext: boolean;
  end;

  -- H2D Rsp of one line, sent together by one answer
  RspMsg: record
    rsp: RspOp;
    go: GoSt;
  end;

  -- snoop waits for the H2D Rsp of each line in flight when it was sent
  SnpMsg: record
    snp: SnpOp;
    wait: array[Line] of boolean;
  end;

  DDMsg: record
    ver: Ver;             -- undefined for write data
    bogus: boolean;
    snoop: boolean;
  end;

  -- host home, per line
  Home: record
    sf: SfSt;
    mem: Ver;
    req: ReqOp;           -- device request accepted
    pull: boolean;        -- pull data expected
    keep: boolean;        -- CleanEvict data to be written
    gopend: boolean;      -- WrInv GO-I after the data
    snp: SnpOp;           -- snoop in flight
    hop: HostOp;
    rsp: SnpRsp;
    hasrsp: boolean;
    gotdata: boolean;
  end;

var
  owed: array[Line] of boolean;     -- dirty data not yet at the host
  cache: array[Line] of CState;
  cdata: array[Line] of Ver;
  tv: array[Line] of boolean;
  trk: array[Line] of Trk;
  ebusy: 0..NE;
  home: array[Line] of Home;

  -- link channels, one slot per line and message class, so any order
  hrsp: array[Line] of array[0..1] of RspMsg;
  hreq: array[Line] of SnpMsg;
  hdat: array[Line] of Ver;
  dreq: array[Line] of ReqOp;
  drsp: array[Line] of SnpRsp;
  ddat: array[Line] of DDMsg;

-- CHANNELS

function RspBusy(l: Line): boolean;
begin
  return !isundefined(hrsp[l][0].rsp) | !isundefined(hrsp[l][1].rsp);
end;

procedure SendRsp(l: Line; op: RspOp; g: GoSt);
begin
  for m: Line do
    assert isundefined(hreq[m].snp) | !hreq[m].wait[l] "H2D Rsp of one line sent apart";
  endfor;
  if isundefined(hrsp[l][0].rsp) then
    hrsp[l][0].rsp := op;
    if op = GO then hrsp[l][0].go := g; endif;
  else
    assert isundefined(hrsp[l][1].rsp) "H2D Rsp overflow";
    hrsp[l][1].rsp := op;
    if op = GO then hrsp[l][1].go := g; endif;
  endif;
end;

procedure PopRsp(l: Line; k: 0..1);
begin
  if k = 0 then hrsp[l][0] := hrsp[l][1]; endif;
  undefine hrsp[l][1];
  if !RspBusy(l) then
    for m: Line do
      if !isundefined(hreq[m].snp) then hreq[m].wait[l] := false; endif;
    endfor;
  endif;
end;

procedure SendSnp(l: Line; op: SnpOp);
begin
  assert isundefined(hreq[l].snp) "two snoops on one line";
  hreq[l].snp := op;
  for m: Line do
    hreq[l].wait[m] := PORT_RULE & RspBusy(m);
  endfor;
end;

procedure SendHD(l: Line; v: Ver);
begin
  assert isundefined(hdat[l]) "H2D Data overflow";
  hdat[l] := v;
end;

procedure SendDQ(l: Line; op: ReqOp);
begin
  assert isundefined(dreq[l]) "D2H Req overflow";
  dreq[l] := op;
end;

procedure SendDR(l: Line; op: SnpRsp);
begin
  assert isundefined(drsp[l]) "D2H Rsp overflow";
  drsp[l] := op;
end;

-- v undefined for write data
procedure SendDD(l: Line; wrdata: boolean; v: Ver; bogus: boolean; snoop: boolean);
begin
  assert isundefined(ddat[l].bogus) "D2H Data overflow";
  if !wrdata then ddat[l].ver := v; endif;
  ddat[l].bogus := bogus;
  ddat[l].snoop := snoop;
end;

-- DEVICE HELPERS

function IsRead(op: ReqOp): boolean;
begin
  return op = RdShared | op = RdAny | op = RdOwn | op = RdOwnNoData;
end;

function IsEvict(op: ReqOp): boolean;
begin
  return op = DirtyEvict | op = CleanEvict | op = CleanEvictNoData;
end;

function IsWeak(op: ReqOp): boolean;
begin
  return op = WOWrInv | op = WOWrInvF;
end;

procedure Alloc(l: Line; op: ReqOp; eng: boolean);
begin
  undefine trk[l];
  tv[l] := true;
  trk[l].op := op;
  trk[l].eng := eng;
  trk[l].issued := false;
  trk[l].hasgo := false;
  trk[l].hasdata := false;
  trk[l].left := false;
  trk[l].pulled := false;
  trk[l].ext := false;
  if eng then ebusy := ebusy + 1; endif;
end;

procedure Retire(l: Line);
begin
  if trk[l].eng then ebusy := ebusy - 1; endif;
  tv[l] := false;
  undefine trk[l];
end;

procedure Invalidate(l: Line);
begin
  cache[l] := CI;
  undefine cdata[l];
end;

-- a new write makes every other copy of the line stale
procedure NewWrite(l: Line);
begin
  if !isundefined(cdata[l]) then cdata[l] := false; endif;
  if tv[l] & !isundefined(trk[l].dver) then trk[l].dver := false; endif;
  if !isundefined(hdat[l]) then hdat[l] := false; endif;
  if !isundefined(ddat[l].ver) then ddat[l].ver := false; endif;
  home[l].mem := false;
end;

-- install once GO and data are both in
procedure TryInstall(l: Line);
var g: GoSt;
begin
  if trk[l].hasgo & (trk[l].hasdata | trk[l].op = RdOwnNoData) then
    g := trk[l].go;
    if g = GI | g = GErr then
      -- data to the engine, not cached
      Invalidate(l);
    elsif trk[l].op = RdOwn | trk[l].op = RdOwnNoData then
      if trk[l].op = RdOwn then
        assert trk[l].dver "stale fill merged";
      endif;
      NewWrite(l);
      cache[l] := CM;
      cdata[l] := true;
      owed[l] := true;
    else
      assert trk[l].dver "stale fill installed";
      cdata[l] := trk[l].dver;
      if g = GM then cache[l] := CM; owed[l] := true;
      elsif g = GE then cache[l] := CE;
      else cache[l] := CS;
      endif;
    endif;
    Retire(l);
  endif;
end;

-- pull data leaves, Bogus is the data-left flag
procedure PullData(l: Line);
begin
  if IsEvict(trk[l].op) then
    SendDD(l, false, trk[l].dver, trk[l].left, false);
  else
    SendDD(l, true, false, false, false);
  endif;
end;

-- HOST HELPERS

function IsI(r: SnpRsp): boolean;
begin
  return r = RspIHitI | r = RspIHitSE | r = RspIFwdM;
end;

-- snoop over: update the filter, then the host agent's own access
procedure SnoopDone(l: Line);
begin
  if IsI(home[l].rsp) then home[l].sf := SFI;
  elsif home[l].rsp = RspSHitSE | home[l].rsp = RspSFwdM then home[l].sf := SFS;
  endif;
  if home[l].hop = HWrite then
    assert IsI(home[l].rsp) "host write while device keeps a copy";
    NewWrite(l);
    home[l].mem := true;
  endif;
  undefine home[l].snp;
  undefine home[l].hop;
  undefine home[l].rsp;
  home[l].hasrsp := false;
  home[l].gotdata := false;
end;

procedure HomeDone(l: Line);
begin
  undefine home[l].req;
  home[l].pull := false;
  home[l].keep := false;
  home[l].gopend := false;
end;

-- START

startstate
  for l: Line do
    owed[l] := false;
    cache[l] := CI;
    undefine cdata[l];
    tv[l] := false;
    undefine trk[l];
    undefine home[l];
    home[l].sf := SFI;
    home[l].mem := true;
    home[l].pull := false;
    home[l].keep := false;
    home[l].gopend := false;
    home[l].hasrsp := false;
    home[l].gotdata := false;
  endfor;
  ebusy := 0;
  undefine hrsp;
  undefine hreq;
  undefine hdat;
  undefine dreq;
  undefine drsp;
  undefine ddat;
end;

-- DEVICE: ENGINE OPERATIONS AND VICTIMS

ruleset l: Line do

  ruleset op: ReqOp do
    rule "read miss"
      (op = RdAny | op = RdShared) & cache[l] = CI & !tv[l] & ebusy < NE
    ==>
      Alloc(l, op, true);
      cache[l] := CP;
    end;

    rule "ownership write miss"
      (op = RdOwn | op = RdOwnNoData) & (cache[l] = CI | cache[l] = CS) & !tv[l]
      & ebusy < NE
    ==>
      undefine cdata[l];
      Alloc(l, op, true);
      cache[l] := CP;
    end;

    rule "uncached write"
      (op = WrInv | op = ItoMWr | op = WOWrInv | op = WOWrInvF) & cache[l] = CI
      & !tv[l] & ebusy < NE
    ==>
      Alloc(l, op, true);
    end;
  end;

  rule "ownership write hit"
    (cache[l] = CE | cache[l] = CM) & !tv[l]
  ==>
    NewWrite(l);
    cdata[l] := true;
    cache[l] := CM;
    owed[l] := true;
  end;

  rule "dirty victim"
    cache[l] = CM & !tv[l]
  ==>
    Alloc(l, DirtyEvict, false);
    trk[l].dver := cdata[l];
    Invalidate(l);
  end;

  ruleset op: ReqOp do
    rule "clean victim"
      (op = CleanEvict | op = CleanEvictNoData) & (cache[l] = CE | cache[l] = CS) & !tv[l]
    ==>
      Alloc(l, op, false);
      trk[l].dver := cdata[l];
      Invalidate(l);
    end;
  end;

  rule "clean victim dropped"
    (cache[l] = CE | cache[l] = CS) & !tv[l]
  ==>
    Invalidate(l);
  end;

  rule "request issue"
    tv[l] & !trk[l].issued & isundefined(dreq[l])
  ==>
    assert !trk[l].left "evict issued for a line already given up";
    trk[l].issued := true;
    SendDQ(l, trk[l].op);
  end;

end;

-- DEVICE: H2D RSP

ruleset l: Line; k: 0..1 do
  rule "H2D Rsp"
    !isundefined(hrsp[l][k].rsp)
  ==>
  var op: RspOp; t: ReqOp; g: GoSt;
  begin
    op := hrsp[l][k].rsp;
    if op = GO then g := hrsp[l][k].go; endif;
    PopRsp(l, k);
    if !tv[l] then error "H2D Rsp for a free tracker"; endif;
    if !trk[l].issued then error "H2D Rsp before the request"; endif;
    t := trk[l].op;
    switch op
    case GO:
      if IsRead(t) & !trk[l].hasgo then
        if (t = RdShared & !(g = GS | g = GI | g = GErr))
           | ((t = RdOwn | t = RdOwnNoData) & !(g = GM | g = GE | g = GErr)) then
          error "illegal GO state";
        endif;
        trk[l].hasgo := true;
        trk[l].go := g;
        TryInstall(l);
      elsif t = CleanEvictNoData & g = GI then
        Retire(l);
      elsif t = WrInv & trk[l].pulled & g = GI then
        Retire(l);
      else
        error "unexpected GO";
      endif;
    case WritePull:
      if t = WrInv & !trk[l].pulled then
        PullData(l);
        trk[l].pulled := true;
      else
        error "unexpected WritePull";
      endif;
    case GO_WritePull:
      if t = DirtyEvict | t = CleanEvict | t = ItoMWr | (t = WrInv & !trk[l].pulled) then
        PullData(l);
        Retire(l);
      else
        error "unexpected GO_WritePull";
      endif;
    case GO_WritePull_Drop:
      if t = CleanEvict then
        Retire(l);
      else
        error "unexpected GO_WritePull_Drop";
      endif;
    case GO_ERR_WritePull:
      if t = DirtyEvict | t = ItoMWr | (t = WrInv & !trk[l].pulled)
         | (IsWeak(t) & !trk[l].pulled & !trk[l].ext) then
        PullData(l);
        Retire(l);
      else
        error "unexpected GO_ERR_WritePull";
      endif;
    case Fast_GO_WritePull:
      if IsWeak(t) & !trk[l].pulled then
        PullData(l);
        trk[l].pulled := true;
        if trk[l].ext then Retire(l); endif;
      else
        error "unexpected Fast_GO_WritePull";
      endif;
    case ExtCmp:
      if IsWeak(t) & !trk[l].ext then
        trk[l].ext := true;
        if trk[l].pulled then Retire(l); endif;
      else
        error "unexpected ExtCmp";
      endif;
    endswitch;
  end;
end;

-- DEVICE: H2D DATA

ruleset l: Line do
  rule "H2D Data"
    !isundefined(hdat[l])
  ==>
  var v: Ver;
  begin
    v := hdat[l];
    undefine hdat[l];
    if !tv[l] then error "H2D Data for a free tracker"; endif;
    if !(trk[l].op = RdAny | trk[l].op = RdShared | trk[l].op = RdOwn) | trk[l].hasdata then
      error "unexpected H2D Data";
    endif;
    trk[l].hasdata := true;
    trk[l].dver := v;
    TryInstall(l);
  end;
end;

-- DEVICE: SNOOPS

ruleset l: Line do
  rule "snoop"
    !isundefined(hreq[l].snp) & !(exists m: Line do hreq[l].wait[m] end)
    & !(tv[l] & IsRead(trk[l].op) & trk[l].hasgo)
  ==>
  var s: SnpOp; t: ReqOp;
  begin
    s := hreq[l].snp;
    undefine hreq[l];
    if tv[l] then
      t := trk[l].op;
      if IsEvict(t) & !trk[l].issued then
        -- cancel the unsent evict
        if t = DirtyEvict then
          SendDR(l, RspIFwdM);
          SendDD(l, false, trk[l].dver, false, true);
        else
          SendDR(l, RspIHitSE);
        endif;
        Retire(l);
      elsif t = DirtyEvict & !trk[l].left then
        SendDR(l, RspIFwdM);
        SendDD(l, false, trk[l].dver, false, true);
        trk[l].left := true;
      elsif t = CleanEvict | t = CleanEvictNoData then
        SendDR(l, RspIHitSE);
      else
        -- other write tracker, evict data gone, or read without GO
        SendDR(l, RspIHitI);
      endif;
    else
      switch cache[l]
      case CM:
        if s = SnpData then
          SendDR(l, RspSFwdM);
          cache[l] := CS;
        else
          SendDR(l, RspIFwdM);
        endif;
        SendDD(l, false, cdata[l], false, true);
        if s != SnpData then Invalidate(l); endif;
      case CE, CS:
        if s = SnpInv then
          SendDR(l, RspIHitSE);
          Invalidate(l);
        elsif s = SnpData then
          SendDR(l, RspSHitSE);
          cache[l] := CS;
        else
          SendDR(l, RspVHitV);
        endif;
      case CI:
        SendDR(l, RspIHitI);
      case CP:
        error "fill pending without a tracker";
      endswitch;
    endif;
    -- the host reads memory when the answer carries no data
    if !(drsp[l] = RspIFwdM | drsp[l] = RspSFwdM) then
      assert home[l].mem "host reads stale memory";
    endif;
  end;
end;

-- HOST HOME

ruleset l: Line do

  ruleset g: GoSt do
    rule "home answers read"
      !isundefined(dreq[l]) & isundefined(home[l].req) & IsRead(dreq[l])
      & isundefined(home[l].snp)
      & ((dreq[l] = RdAny)
         | (dreq[l] = RdShared & (g = GS | g = GI | g = GErr))
         | ((dreq[l] = RdOwn | dreq[l] = RdOwnNoData) & (g = GM | g = GE | g = GErr)))
    ==>
      assert home[l].mem "home supplies stale data";
      SendRsp(l, GO, g);
      if dreq[l] != RdOwnNoData then SendHD(l, home[l].mem); endif;
      undefine dreq[l];
      if g = GM | g = GE then home[l].sf := SFE;
      elsif g = GS then home[l].sf := SFS;
      endif;
      HomeDone(l);
    end;
  end;

  ruleset op: RspOp do
    rule "home answers write"
      !isundefined(dreq[l]) & isundefined(home[l].req) & !IsRead(dreq[l])
      & isundefined(home[l].snp)
      & ((op = GO_WritePull & dreq[l] != CleanEvictNoData & !IsWeak(dreq[l]))
         | (op = GO_ERR_WritePull & dreq[l] != CleanEvict & dreq[l] != CleanEvictNoData)
         | (op = GO_WritePull_Drop & dreq[l] = CleanEvict)
         | (op = GO & dreq[l] = CleanEvictNoData)
         | (op = WritePull & dreq[l] = WrInv)
         | ((op = Fast_GO_WritePull | op = ExtCmp) & IsWeak(dreq[l])))
    ==>
      home[l].req := dreq[l];
      undefine dreq[l];
      if IsEvict(home[l].req) then
        home[l].keep := home[l].req = CleanEvict & home[l].sf != SFI;
        home[l].sf := SFI;
      endif;
      switch op
      case GO:
        SendRsp(l, GO, GI);
        HomeDone(l);
      case GO_WritePull_Drop:
        SendRsp(l, op, GI);
        HomeDone(l);
      case Fast_GO_WritePull:
        SendRsp(l, Fast_GO_WritePull, GI);
        SendRsp(l, ExtCmp, GI);
        home[l].pull := true;
      case ExtCmp:
        SendRsp(l, ExtCmp, GI);
        SendRsp(l, Fast_GO_WritePull, GI);
        home[l].pull := true;
      case WritePull:
        SendRsp(l, WritePull, GI);
        home[l].pull := true;
        home[l].gopend := true;
      else
        SendRsp(l, op, GI);
        home[l].pull := true;
      endswitch;
    end;
  end;

  -- host agent access, snooping while the filter lists the device
  ruleset hop: HostOp do
    ruleset s: SnpOp do
      rule "host access"
        isundefined(home[l].snp) & !home[l].pull & home[l].sf != SFI
        & (hop = HWrite -> s = SnpInv)
        & (hop = HRead -> s != SnpInv)
      ==>
        home[l].snp := s;
        home[l].hop := hop;
        home[l].hasrsp := false;
        home[l].gotdata := false;
        SendSnp(l, s);
      end;
    end;
  end;

  rule "host write without snoop"
    isundefined(home[l].snp) & !home[l].pull & home[l].sf = SFI
  ==>
    assert !owed[l] "host write while dirty data is outstanding";
    NewWrite(l);
    home[l].mem := true;
  end;

end;

ruleset l: Line do
  rule "home snoop response"
    !isundefined(drsp[l])
  ==>
  var r: SnpRsp;
  begin
    r := drsp[l];
    undefine drsp[l];
    if isundefined(home[l].snp) | home[l].hasrsp then error "unexpected snoop response"; endif;
    if home[l].snp = SnpInv & !IsI(r) then error "SnpInv answered without I"; endif;
    if home[l].snp = SnpData & r = RspVHitV then error "SnpData answered RspVHitV"; endif;
    if home[l].gotdata & !(r = RspIFwdM | r = RspSFwdM) then error "snoop data without Fwd"; endif;
    home[l].rsp := r;
    home[l].hasrsp := true;
    if home[l].gotdata = (r = RspIFwdM | r = RspSFwdM) then SnoopDone(l); endif;
  end;
end;

ruleset l: Line do
  rule "home data"
    !isundefined(ddat[l].bogus)
  ==>
  var d: DDMsg;
  begin
    d := ddat[l];
    undefine ddat[l];
    if d.snoop then
      -- snoop data may arrive before its response
      if isundefined(home[l].snp) | home[l].gotdata
         | (home[l].hasrsp & !(home[l].rsp = RspIFwdM | home[l].rsp = RspSFwdM)) then
        error "unexpected snoop data";
      endif;
      assert !d.bogus "Bogus snoop data";
      assert d.ver "stale snoop data";
      assert owed[l] "dirty data sent twice";
      owed[l] := false;
      home[l].mem := d.ver;
      home[l].gotdata := true;
      if home[l].hasrsp then SnoopDone(l); endif;
    else
      if !home[l].pull then error "unexpected pull data"; endif;
      home[l].pull := false;
      if d.bogus then
        assert IsEvict(home[l].req) "Bogus on a write";
      elsif home[l].req = DirtyEvict then
        assert d.ver "stale evict data";
        assert owed[l] "dirty data sent twice";
        owed[l] := false;
        home[l].mem := d.ver;
      elsif home[l].req = CleanEvict then
        if home[l].keep then
          assert d.ver "stale clean evict data";
          home[l].mem := d.ver;
        endif;
      else
        NewWrite(l);
        home[l].mem := true;
      endif;
      if home[l].gopend then SendRsp(l, GO, GI); endif;
      HomeDone(l);
    endif;
  end;
end;

-- PROPERTIES

invariant "valid copy is current"
  forall l: Line do
    (cache[l] = CS | cache[l] = CE | cache[l] = CM) -> cdata[l]
  end;

invariant "single writer"
  forall l: Line do
    (cache[l] = CE | cache[l] = CM) -> home[l].sf = SFE
  end;

invariant "shared copy tracked"
  forall l: Line do
    cache[l] = CS -> home[l].sf != SFI
  end;

invariant "modified line owes data"
  forall l: Line do
    cache[l] = CM -> owed[l]
  end;

invariant "dirty data not lost"
  forall l: Line do
    owed[l] ->
      (cache[l] = CM
       | (tv[l] & trk[l].op = DirtyEvict & !trk[l].left)
       | (!isundefined(ddat[l].bogus) & !ddat[l].bogus & !isundefined(ddat[l].ver)))
  end;

invariant "host read sees current memory"
  forall l: Line do
    (home[l].sf != SFE & !home[l].pull & isundefined(home[l].snp)) -> home[l].mem
  end;

liveness "quiescent"
  forall l: Line do
    !tv[l] & isundefined(home[l].snp) & isundefined(home[l].req) & !RspBusy(l)
    & isundefined(hreq[l].snp) & isundefined(hdat[l]) & isundefined(dreq[l])
    & isundefined(drsp[l]) & isundefined(ddat[l].bogus)
  end;
