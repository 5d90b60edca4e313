-- Home node protocol, message level

-- Three caching agents and one I/O agent with two request slots share two
-- lines. The filter holds a single entry, so the two lines collide and an
-- allocation evicts the other line's entry. The sharer field is one pointer
-- that overflows to a two-bit coarse vector (agents 0 and 1 share a group).
-- Every message class has its own slot, so delivery order is free.
--
-- Data is kept as one freshness bit per line: a write marks the writer's
-- copy fresh and every other copy, message and memory stale. A check that
-- data is the latest value is then a check that it is fresh, which keeps the
-- state space small. A partial write or an atomic must merge over a fresh
-- line, which is what the model checks of them.

const
  NumAg: 3;
  NumIo: 2;
  NumAddr: 2;
  MaxChain: 6;
  IoReads: true;
  IoWrites: true;
  -- size cuts: line 1 is used by agent 2 alone, agent 2 only reads shared
  -- on line 0, and the I/O agent uses line 0 only
  Line1Alone: true;
  Agent2Shared: true;
  IoOneLine: true;

type
  Agent: 0..NumAg-1;
  Node: 0..NumAg+NumIo-1;
  IoNode: NumAg..NumAg+NumIo-1;
  Addr: 0..NumAddr-1;
  Group: 0..1;
  Line: boolean;
  Count: 0..NumAg;
  ChainId: 0..NumAg+NumIo;

  CState: enum { CI, CS, CE, CO, CM };
  DState: enum { SfI, SfS, SfE, SfO };
  Op: enum { RS, RU, CU, RO, WB, EV, WF, WP, AT };
  SnpOp: enum { SSF, SUF, SOF, SINV, SCI };

  Entry: record
    st: DState;
    owner: Agent;
    ptrv: boolean;
    ptr: Agent;
    coarse: boolean;
    cv: array [Group] of boolean;
  end;

  -- messages, one slot per class and endpoint
  ReqMsg: record
    v: boolean;
    op: Op;
    addr: Addr;
  end;

  SnpMsg: record
    v: boolean;
    op: SnpOp;
    fwdTo: Node;
    ev: boolean;
    tn: Node;
  end;

  SnpRspMsg: record
    v: boolean;
    hasData: boolean;
    fwd: boolean;
    d: Line;
    ev: boolean;
    tn: Node;
  end;

  DataMsg: record
    v: boolean;
    isData: boolean;
    st: CState;
    d: Line;
  end;

  WdMsg: record
    v: boolean;
    d: Line;
  end;

  AgRec: record
    cs: array [Addr] of CState;
    d: array [Addr] of Line;
    pend: boolean;
    pop: Op;
    pa: Addr;
    wbs: CState;
    wbd: Line;
  end;

  IoRec: record
    pend: boolean;
    pop: Op;
    pa: Addr;
    wd: Line;
    accepted: boolean;
  end;

  Trk: record
    busy: boolean;
    op: Op;
    addr: Addr;
    looked: boolean;
    acks: Count;
    snp2: boolean;
    own2: Agent;
    fwdExp: boolean;
    fwdOk: boolean;
    memRd: boolean;
    owesRsp: boolean;
    grant: CState;
    wbPost: boolean;
    dreq: boolean;
    din: boolean;
    wd: Line;
    rec: boolean;
    rd: Line;
    ackOwed: boolean;
    older: boolean;
    committed: boolean;
  end;

  EvRec: record
    busy: boolean;
    addr: Addr;
    e: Entry;
    started: boolean;
    acks: Count;
    rec: boolean;
    rd: Line;
  end;

  ChainRec: record
    n: 0..MaxChain;
    q: array [0..MaxChain-1] of ChainId;
  end;

var
  ag: array [Agent] of AgRec;
  io: array [IoNode] of IoRec;
  trk: array [Node] of Trk;
  sfv: boolean;
  sftag: Addr;
  sf: Entry;
  evb: EvRec;
  chain: array [Addr] of ChainRec;
  mem: array [Addr] of Line;

  req: array [Node] of ReqMsg;
  snp: array [Agent] of array [Addr] of SnpMsg;
  srsp: array [Agent] of array [Addr] of SnpRspMsg;
  hrsp: array [Node] of DataMsg;
  fdat: array [Node] of DataMsg;
  dreq: array [Node] of boolean;
  wdat: array [Node] of WdMsg;
  cack: array [Node] of boolean;

-- ------------------------------------------------------------------
-- Helpers
-- ------------------------------------------------------------------

function grp(a: Agent): Group;
begin
  if a = 2 then return 1; else return 0; endif;
end;

function isIo(n: Node): boolean;
begin
  return n >= NumAg;
end;

function hasOwner(e: Entry): boolean;
begin
  return e.st = SfE | e.st = SfO;
end;

function inShr(e: Entry; a: Agent): boolean;
begin
  if e.st = SfI then return false; endif;
  if e.coarse then return e.cv[grp(a)]; endif;
  return e.ptrv & e.ptr = a;
end;

function inEntry(e: Entry; a: Agent): boolean;
begin
  if hasOwner(e) & e.owner = a then return true; endif;
  return inShr(e, a);
end;

function precise(e: Entry; a: Agent): boolean;
begin
  return e.st != SfI & !e.coarse & e.ptrv & e.ptr = a;
end;

function shrEmpty(e: Entry): boolean;
begin
  if e.coarse then return !e.cv[0] & !e.cv[1]; endif;
  return !e.ptrv;
end;

procedure clrShr(var e: Entry);
begin
  e.coarse := false;
  e.cv[0] := false;
  e.cv[1] := false;
  e.ptrv := false;
  undefine e.ptr;
end;

procedure clrEntry(var e: Entry);
begin
  e.st := SfI;
  undefine e.owner;
  clrShr(e);
end;

procedure addShr(var e: Entry; a: Agent);
begin
  if e.coarse then
    e.cv[grp(a)] := true;
  elsif !e.ptrv then
    e.ptrv := true;
    e.ptr := a;
  elsif e.ptr != a then
    -- overflow to coarse
    e.coarse := true;
    e.cv[grp(e.ptr)] := true;
    e.cv[grp(a)] := true;
    e.ptrv := false;
    undefine e.ptr;
  endif;
end;

procedure remShr(var e: Entry; a: Agent);
begin
  if !e.coarse & e.ptrv & e.ptr = a then
    e.ptrv := false;
    undefine e.ptr;
  endif;
end;

-- drop the owner and settle the state
procedure remOwner(var e: Entry);
begin
  undefine e.owner;
  if shrEmpty(e) then clrEntry(e); else e.st := SfS; endif;
end;

procedure sendSnp(a: Agent; x: Addr; o: SnpOp; fwdTo: Node; ev: boolean; tn: Node);
begin
  assert !snp[a][x].v "two snoops to one agent and line";
  snp[a][x].v := true;
  snp[a][x].op := o;
  snp[a][x].ev := ev;
  if ev then undefine snp[a][x].tn; else snp[a][x].tn := tn; endif;
  if o = SSF | o = SUF | o = SOF then
    snp[a][x].fwdTo := fwdTo;
  else
    undefine snp[a][x].fwdTo;
  endif;
end;

-- SnpInv to every sharer but the requester and the owner
procedure invShr(e: Entry; x: Addr; skipReq: boolean; r: Node; ev: boolean; tn: Node; var n: Count);
begin
  for a: Agent do
    if inShr(e, a) & !(skipReq & !isIo(r) & a = r) & !(hasOwner(e) & e.owner = a) then
      sendSnp(a, x, SINV, r, ev, tn);
      n := n + 1;
    endif;
  endfor;
end;

procedure sendHome(n: Node; isData: boolean; st: CState; d: Line);
begin
  assert !hrsp[n].v "two home responses to one requester";
  hrsp[n].v := true;
  hrsp[n].isData := isData;
  hrsp[n].st := st;
  if isData then hrsp[n].d := d; else undefine hrsp[n].d; endif;
end;

procedure popChain(x: Addr);
begin
  for i: 0..MaxChain-2 do
    if i + 1 < chain[x].n then
      chain[x].q[i] := chain[x].q[i+1];
    else
      undefine chain[x].q[i];
    endif;
  endfor;
  undefine chain[x].q[MaxChain-1];
  chain[x].n := chain[x].n - 1;
end;

procedure pushChain(x: Addr; id: ChainId);
begin
  assert chain[x].n < MaxChain "chain overflow";
  chain[x].q[chain[x].n] := id;
  chain[x].n := chain[x].n + 1;
end;

-- eviction goes behind a head that has looked up, else at the head
procedure insertEvict(x: Addr);
var pos: 0..MaxChain;
begin
  assert chain[x].n < MaxChain "chain overflow";
  pos := 0;
  if chain[x].n > 0 then
    if chain[x].q[0] != NumAg+NumIo then
      if trk[chain[x].q[0]].looked then pos := 1; endif;
    endif;
  endif;
  for i: 0..MaxChain-1 do
    if MaxChain-1-i > pos & MaxChain-1-i <= chain[x].n then
      chain[x].q[MaxChain-1-i] := chain[x].q[MaxChain-2-i];
    endif;
  endfor;
  chain[x].q[pos] := NumAg+NumIo;
  chain[x].n := chain[x].n + 1;
end;

procedure freeTrk(t: Node);
begin
  undefine trk[t];
  trk[t].busy := false;
end;

function fresh(d: Line): boolean;
begin
  return d;
end;

-- line x was written: every other copy of it is stale now
procedure staleAll(x: Addr);
begin
  mem[x] := false;
  for a: Agent do
    if ag[a].cs[x] != CI then ag[a].d[x] := false; endif;
    if ag[a].pend & (ag[a].pop = WB | ag[a].pop = EV) & ag[a].pa = x then ag[a].wbd := false; endif;
    if srsp[a][x].v & srsp[a][x].hasData then srsp[a][x].d := false; endif;
    if ag[a].pend & ag[a].pa = x then
      if fdat[a].v then fdat[a].d := false; endif;
      if hrsp[a].v & hrsp[a].isData then hrsp[a].d := false; endif;
    endif;
  endfor;
  for n: Node do
    if trk[n].busy & trk[n].addr = x then
      if trk[n].din & trk[n].op = WB then trk[n].wd := false; endif;
      if trk[n].rec then trk[n].rd := false; endif;
      if wdat[n].v & trk[n].op = WB then wdat[n].d := false; endif;
    endif;
  endfor;
  for s: IoNode do
    if io[s].pend & io[s].pa = x then
      if fdat[s].v then fdat[s].d := false; endif;
      if hrsp[s].v & hrsp[s].isData then hrsp[s].d := false; endif;
    endif;
  endfor;
  if evb.busy & evb.addr = x & evb.rec then evb.rd := false; endif;
end;

function allocates(o: Op): boolean;
begin
  return o = RS | o = RU | o = CU;
end;

-- ------------------------------------------------------------------
-- Home actions. The home acts as soon as an action is enabled, so every
-- rule that changes what the home knows ends by settling it. The pipeline
-- timing of these steps is the subject of the filter pipeline model.
-- ------------------------------------------------------------------

procedure lookup(n: Node);
var x: Addr; e: Entry; r: Agent; hit: boolean; cnt: Count;
  begin
    x := trk[n].addr;
    assert !(evb.busy & evb.addr = x) "lookup of a line under eviction";
    hit := sfv & sftag = x;
    if hit then e := sf; else clrEntry(e); endif;
    cnt := 0;
    trk[n].looked := true;

    -- a recorded owner reading again has dropped a clean E line; a
    -- WriteBack or Evict from the owner must still see it as owner
    if !isIo(n) then
      r := n;
      if allocates(trk[n].op) & hasOwner(e) & e.owner = r then remOwner(e); endif;
    endif;

    -- allocate, moving a victim to the eviction buffer
    if allocates(trk[n].op) & !hit then
      if sfv then
        evb.busy := true;
        evb.addr := sftag;
        evb.e := sf;
        evb.started := false;
        evb.acks := 0;
        evb.rec := false;
        undefine evb.rd;
        insertEvict(sftag);
      endif;
      sfv := true;
      sftag := x;
    endif;

    switch trk[n].op
    case RS:
      if e.st = SfI then
        trk[n].memRd := true; trk[n].grant := CE;
        clrEntry(e); e.st := SfE; e.owner := r;
      elsif e.st = SfS then
        trk[n].memRd := true; trk[n].grant := CS;
        addShr(e, r);
      else
        sendSnp(e.owner, x, SSF, n, false, n); cnt := 1;
        trk[n].fwdExp := true; trk[n].grant := CS;
        e.st := SfO; addShr(e, r);
      endif;
    case RU, CU:
      if trk[n].op = CU & precise(e, r) then
        invShr(e, x, true, n, false, n, cnt);
        if hasOwner(e) then
          sendSnp(e.owner, x, SINV, n, false, n); cnt := cnt + 1;
          trk[n].grant := CM;
        else
          trk[n].grant := CE;
        endif;
        trk[n].owesRsp := true;
      elsif e.st = SfI | e.st = SfS then
        invShr(e, x, true, n, false, n, cnt);
        trk[n].memRd := true; trk[n].grant := CE;
      elsif e.st = SfE then
        sendSnp(e.owner, x, SUF, n, false, n); cnt := 1;
        trk[n].fwdExp := true; trk[n].grant := CE;
      else
        invShr(e, x, true, n, false, n, cnt);
        if cnt = 0 then
          sendSnp(e.owner, x, SUF, n, false, n); cnt := 1;
        else
          trk[n].snp2 := true; trk[n].own2 := e.owner;
        endif;
        trk[n].fwdExp := true; trk[n].grant := CE;
      endif;
      clrEntry(e); e.st := SfE; e.owner := r;
    case RO:
      trk[n].grant := CI;
      if hasOwner(e) then
        sendSnp(e.owner, x, SOF, n, false, n); cnt := 1;
        trk[n].fwdExp := true;
      else
        trk[n].memRd := true;
      endif;
    case WB:
      trk[n].owesRsp := true;
      if hasOwner(e) & e.owner = r then
        trk[n].wbPost := true;
        remOwner(e);
      endif;
    case EV:
      trk[n].owesRsp := true;
      if hasOwner(e) & e.owner = r then
        remOwner(e);
      elsif precise(e, r) then
        remShr(e, r);
        if shrEmpty(e) then
          if e.st = SfS then clrEntry(e); else e.st := SfE; endif;
        endif;
      endif;
    case WF, WP, AT:
      invShr(e, x, true, n, false, n, cnt);
      if hasOwner(e) then
        if trk[n].op = WF then
          sendSnp(e.owner, x, SINV, n, false, n);
        else
          sendSnp(e.owner, x, SCI, n, false, n);
        endif;
        cnt := cnt + 1;
      endif;
      trk[n].owesRsp := true;
      clrEntry(e);
    endswitch;
    trk[n].acks := cnt;

    -- write the final state
    if sfv & sftag = x then
      if e.st = SfI then sfv := false; undefine sftag; clrEntry(sf); else sf := e; endif;
    endif;
  end;


procedure finalResponse(n: Node);
var x: Addr; line: Line; old: Line;
  begin
    x := trk[n].addr;
    switch trk[n].op
    case WB:
      if trk[n].wbPost then
        assert fresh(trk[n].wd) "written-back data is not the latest";
        mem[x] := trk[n].wd;
      endif;
      sendHome(n, false, CI, line);
    case EV:
      sendHome(n, false, CI, line);
    case CU:
      sendHome(n, false, trk[n].grant, line);
    case WF:
      staleAll(x);
      mem[x] := trk[n].wd;
      sendHome(n, false, CI, line);
    case WP:
      if trk[n].rec then line := trk[n].rd; else line := mem[x]; endif;
      assert fresh(line) "partial write merged over stale data";
      staleAll(x);
      mem[x] := true;
      sendHome(n, false, CI, line);
    case AT:
      if trk[n].rec then old := trk[n].rd; else old := mem[x]; endif;
      assert fresh(old) "atomic read stale data";
      sendHome(n, true, CI, old);
      staleAll(x);
      mem[x] := true;
    endswitch;
    trk[n].owesRsp := false;
    trk[n].committed := true;
    -- the other write of the stream may commit now
    if trk[n].op = WF | trk[n].op = WP then
      for o: IoNode do
        if o != n & trk[o].busy then trk[o].older := false; endif;
      endfor;
    endif;
  end;


-- one enabled action of tracker n
procedure stepTracker(n: Node);
var x: Addr;
begin
  if !trk[n].busy then return; endif;
  if trk[n].busy & !trk[n].looked & chain[trk[n].addr].n > 0 & chain[trk[n].addr].q[0] = n & !(allocates(trk[n].op) & sfv & sftag != trk[n].addr & evb.busy) then
    lookup(n);
    return;
  endif;
  if trk[n].busy & trk[n].looked & trk[n].snp2 & trk[n].acks = 0 then
    sendSnp(trk[n].own2, trk[n].addr, SUF, n, false, n);
    trk[n].acks := 1;
    trk[n].snp2 := false;
    undefine trk[n].own2;
    return;
  endif;
  if trk[n].busy & trk[n].looked & trk[n].fwdExp & !trk[n].snp2 & trk[n].acks = 0 then
    trk[n].fwdExp := false;
    if !trk[n].fwdOk then trk[n].memRd := true; endif;
    return;
  endif;
  if trk[n].busy & trk[n].looked & trk[n].memRd & !trk[n].snp2 & !trk[n].fwdExp & trk[n].acks = 0 then
    assert fresh(mem[trk[n].addr]) "memory stale when read";
    sendHome(n, true, trk[n].grant, mem[trk[n].addr]);
    trk[n].memRd := false;
    return;
  endif;
  if trk[n].busy & trk[n].looked & trk[n].owesRsp & trk[n].acks = 0 & (!trk[n].dreq | trk[n].din) & !((trk[n].op = WF | trk[n].op = WP) & trk[n].older) then
    finalResponse(n);
    return;
  endif;
  if trk[n].busy & trk[n].looked & trk[n].acks = 0 & !trk[n].snp2 & !trk[n].fwdExp & !trk[n].memRd & !trk[n].owesRsp & !trk[n].ackOwed & (!trk[n].dreq | trk[n].din) then
    x := trk[n].addr;
    assert chain[x].q[0] = n "completing tracker is not head";
    popChain(x);
    freeTrk(n);
  endif;
end;

-- one enabled action of the eviction entry
procedure stepEvict();
var cnt: Count;
begin
  if evb.busy & !evb.started & chain[evb.addr].n > 0 & chain[evb.addr].q[0] = NumAg+NumIo then
    cnt := 0;
    invShr(evb.e, evb.addr, false, 0, true, 0, cnt);
    if hasOwner(evb.e) then
      sendSnp(evb.e.owner, evb.addr, SCI, 0, true, 0);
      cnt := cnt + 1;
    endif;
    evb.acks := cnt;
    evb.started := true;
    return;
  endif;
  if evb.busy & evb.started & evb.acks = 0 then
    if evb.rec then
      assert fresh(evb.rd) "recalled data is not the latest";
      mem[evb.addr] := evb.rd;
    endif;
    popChain(evb.addr);
    undefine evb;
    evb.busy := false;
  endif;
end;

-- run home actions to a fixpoint
procedure settle();
begin
  for k: 0..11 do
    for n: Node do
      stepTracker(n);
    endfor;
    stepEvict();
  endfor;
end;

-- ------------------------------------------------------------------
-- Start state
-- ------------------------------------------------------------------

startstate
begin
  undefine ag;
  undefine io;
  undefine trk;
  undefine evb;
  undefine chain;
  undefine req;
  undefine snp;
  undefine srsp;
  undefine hrsp;
  undefine fdat;
  undefine wdat;
  undefine sf;
  undefine sftag;
  for a: Agent do
    for x: Addr do
      ag[a].cs[x] := CI;
      snp[a][x].v := false;
      srsp[a][x].v := false;
    endfor;
    ag[a].pend := false;
  endfor;
  for s: IoNode do
    io[s].pend := false;
  endfor;
  for n: Node do
    trk[n].busy := false;
    req[n].v := false;
    hrsp[n].v := false;
    fdat[n].v := false;
    dreq[n] := false;
    wdat[n].v := false;
    cack[n] := false;
  endfor;
  for x: Addr do
    chain[x].n := 0;
    mem[x] := true;
  endfor;
  sfv := false;
  clrEntry(sf);
  evb.busy := false;
end;

-- ------------------------------------------------------------------
-- Caching agents
-- ------------------------------------------------------------------

ruleset a: Agent; x: Addr do

  rule "issue ReadShared"
    !ag[a].pend & ag[a].cs[x] = CI
        & !(Line1Alone & x != 0 & a != 2)
  ==>
  begin
    ag[a].pend := true; ag[a].pop := RS; ag[a].pa := x;
    req[a].v := true; req[a].op := RS; req[a].addr := x;
  end;

  rule "issue ReadUnique"
    !ag[a].pend & (ag[a].cs[x] = CI | ag[a].cs[x] = CS) & !(Agent2Shared & a = 2 & x = 0)
        & !(Line1Alone & x != 0 & a != 2)
  ==>
  begin
    ag[a].pend := true; ag[a].pop := RU; ag[a].pa := x;
    req[a].v := true; req[a].op := RU; req[a].addr := x;
  end;

  rule "issue CleanUnique"
    !ag[a].pend & ag[a].cs[x] = CS & !(Agent2Shared & a = 2 & x = 0)
        & !(Line1Alone & x != 0 & a != 2)
  ==>
  begin
    ag[a].pend := true; ag[a].pop := CU; ag[a].pa := x;
    req[a].v := true; req[a].op := CU; req[a].addr := x;
  end;

  rule "issue WriteBack"
    !ag[a].pend & (ag[a].cs[x] = CM | ag[a].cs[x] = CO)
        & !(Line1Alone & x != 0 & a != 2)
  ==>
  begin
    ag[a].pend := true; ag[a].pop := WB; ag[a].pa := x;
    ag[a].wbs := ag[a].cs[x]; ag[a].wbd := ag[a].d[x];
    ag[a].cs[x] := CI; undefine ag[a].d[x];
    req[a].v := true; req[a].op := WB; req[a].addr := x;
  end;

  rule "issue Evict"
    !ag[a].pend & ag[a].cs[x] = CE
        & !(Line1Alone & x != 0 & a != 2)
  ==>
  begin
    ag[a].pend := true; ag[a].pop := EV; ag[a].pa := x;
    ag[a].wbs := CE; ag[a].wbd := ag[a].d[x];
    ag[a].cs[x] := CI; undefine ag[a].d[x];
    req[a].v := true; req[a].op := EV; req[a].addr := x;
  end;

  -- a CleanUnique requester keeps its copy until the answer
  rule "silent drop"
    (ag[a].cs[x] = CS | ag[a].cs[x] = CE)
    & !(ag[a].pend & ag[a].pop = CU & ag[a].pa = x)
  ==>
  begin
    ag[a].cs[x] := CI; undefine ag[a].d[x];
  end;

  rule "store"
    (ag[a].cs[x] = CE | ag[a].cs[x] = CM)
  ==>
  begin
    ag[a].cs[x] := CM;
    staleAll(x);
    ag[a].d[x] := true;
  end;

  -- snoops, from the writeback buffer while a WriteBack or Evict is out
  rule "snoop"
    snp[a][x].v
  ==>
  var st: CState; d: Line; wbuf: boolean;
  begin
    assert !srsp[a][x].v "snoop response slot busy";
    wbuf := ag[a].pend & (ag[a].pop = WB | ag[a].pop = EV) & ag[a].pa = x;
    if wbuf then st := ag[a].wbs; d := ag[a].wbd; else st := ag[a].cs[x]; endif;
    if !wbuf & st != CI then d := ag[a].d[x]; endif;
    srsp[a][x].v := true;
    srsp[a][x].ev := snp[a][x].ev;
    if snp[a][x].ev then undefine srsp[a][x].tn; else srsp[a][x].tn := snp[a][x].tn; endif;
    srsp[a][x].fwd := false;
    srsp[a][x].hasData := false;
    undefine srsp[a][x].d;
    switch snp[a][x].op
    case SSF, SUF, SOF:
      if st = CE | st = CM | st = CO then
        assert !fdat[snp[a][x].fwdTo].v "two forwarded lines to one requester";
        fdat[snp[a][x].fwdTo].v := true;
        fdat[snp[a][x].fwdTo].isData := true;
        fdat[snp[a][x].fwdTo].d := d;
        srsp[a][x].fwd := true;
        if snp[a][x].op = SSF then
          fdat[snp[a][x].fwdTo].st := CS;
          st := CO;
        elsif snp[a][x].op = SUF then
          if st = CE then fdat[snp[a][x].fwdTo].st := CE; else fdat[snp[a][x].fwdTo].st := CM; endif;
          st := CI;
        else
          fdat[snp[a][x].fwdTo].st := CI;
        endif;
      endif;
    case SINV:
      st := CI;
    case SCI:
      if st = CE | st = CM | st = CO then
        srsp[a][x].hasData := true;
        srsp[a][x].d := d;
      endif;
      st := CI;
    endswitch;
    if wbuf then
      ag[a].wbs := st;
    else
      ag[a].cs[x] := st;
      if st = CI then undefine ag[a].d[x]; endif;
    endif;
    undefine snp[a][x];
    snp[a][x].v := false;
  end;

endruleset;

ruleset a: Agent do

  rule "data to agent"
    hrsp[a].v | fdat[a].v
  ==>
  var m: DataMsg;
  begin
    assert ag[a].pend "response with no request";
    if fdat[a].v then m := fdat[a]; undefine fdat[a]; fdat[a].v := false;
    else m := hrsp[a]; undefine hrsp[a]; hrsp[a].v := false; endif;
    switch ag[a].pop
    case RS, RU, CU:
      if m.isData then
        assert m.st != CI "read granted nothing";
        ag[a].d[ag[a].pa] := m.d;
      else
        assert ag[a].pop = CU "Comp without data for a read";
        assert ag[a].cs[ag[a].pa] = CS "CleanUnique requester lost its copy";
      endif;
      ag[a].cs[ag[a].pa] := m.st;
      cack[a] := true;
      ag[a].pend := false;
      undefine ag[a].pop;
      undefine ag[a].pa;
    case WB, EV:
      assert !m.isData "data for a WriteBack";
      assert !dreq[a] "Comp before the DataReq was served";
      ag[a].pend := false;
      undefine ag[a].pop;
      undefine ag[a].pa;
      undefine ag[a].wbs;
      undefine ag[a].wbd;
    else
      error "unexpected response";
    endswitch;
  end;

  rule "DataReq to agent"
    dreq[a]
  ==>
  begin
    assert ag[a].pend & ag[a].pop = WB "DataReq without WriteBack";
    dreq[a] := false;
    wdat[a].v := true;
    wdat[a].d := ag[a].wbd;
  end;

endruleset;

-- ------------------------------------------------------------------
-- I/O agent, two request slots of one stream
-- ------------------------------------------------------------------

ruleset s: IoNode; x: Addr do

  rule "io ReadOnce"
    IoReads & !io[s].pend & !(IoOneLine & x != 0)
    ==>
  begin
    io[s].pend := true; io[s].pop := RO; io[s].pa := x; io[s].accepted := false;
    req[s].v := true; req[s].op := RO; req[s].addr := x;
  end;

  rule "io Atomic"
    IoWrites & !io[s].pend & !(IoOneLine & x != 0)
    ==>
  begin
    io[s].pend := true; io[s].pop := AT; io[s].pa := x; io[s].accepted := false;
    req[s].v := true; req[s].op := AT; req[s].addr := x;
  end;

  -- a write goes only once every earlier one was accepted
  ruleset full: boolean do
    rule "io write"
      IoWrites & !io[s].pend & !(IoOneLine & x != 0)
      & forall o: IoNode do o = s | !io[o].pend | io[o].accepted endforall
      ==>
    begin
      io[s].pend := true; io[s].pa := x; io[s].accepted := false;
      if full then io[s].pop := WF; else io[s].pop := WP; endif;
      io[s].wd := true;
      req[s].v := true; req[s].op := io[s].pop; req[s].addr := x;
    end;
  endruleset;

endruleset;

ruleset s: IoNode do

  rule "data to io"
    hrsp[s].v | fdat[s].v
  ==>
  var m: DataMsg;
  begin
    assert io[s].pend "response with no request";
    if fdat[s].v then m := fdat[s]; undefine fdat[s]; fdat[s].v := false;
    else m := hrsp[s]; undefine hrsp[s]; hrsp[s].v := false; endif;
    if io[s].pop = RO | io[s].pop = AT then
      assert m.isData "read answered without data";
    else
      assert !m.isData "write answered with data";
      assert !dreq[s] "Comp before DataReq was served";
    endif;
    undefine io[s];
    io[s].pend := false;
  end;

  rule "DataReq to io"
    dreq[s]
  ==>
  begin
    assert io[s].pend & (io[s].pop = WF | io[s].pop = WP) "DataReq without a write";
    dreq[s] := false;
    wdat[s].v := true;
    wdat[s].d := io[s].wd;
  end;

endruleset;

-- ------------------------------------------------------------------
-- Home: acceptance, lookup, responses, completion
-- ------------------------------------------------------------------

ruleset n: Node do

  -- one tracker per requester: a new request waits for the last to free
  rule "home accepts request"
    req[n].v & !trk[n].busy
  ==>
  begin
    assert !trk[n].busy "tracker busy";
    undefine trk[n];
    trk[n].busy := true;
    trk[n].op := req[n].op;
    trk[n].addr := req[n].addr;
    trk[n].looked := false;
    trk[n].acks := 0;
    trk[n].snp2 := false;
    trk[n].fwdExp := false;
    trk[n].fwdOk := false;
    trk[n].memRd := false;
    trk[n].owesRsp := false;
    trk[n].wbPost := false;
    trk[n].din := false;
    trk[n].rec := false;
    -- CompAck can overtake the forwarding owner's snoop response
    trk[n].ackOwed := !isIo(n) & allocates(req[n].op);
    trk[n].dreq := req[n].op = WB | req[n].op = WF | req[n].op = WP;
    if trk[n].dreq then dreq[n] := true; endif;
    -- an older write of the stream still to commit
    trk[n].older := false;
    trk[n].committed := false;
    if isIo(n) & (req[n].op = WF | req[n].op = WP) then
      for o: IoNode do
        if o != n & trk[o].busy then
          if (trk[o].op = WF | trk[o].op = WP) & !trk[o].committed then trk[n].older := true; endif;
        endif;
      endfor;
    endif;
    if isIo(n) then io[n].accepted := true; endif;
    pushChain(req[n].addr, n);
    undefine req[n];
    req[n].v := false;
    settle();
  end;

  
  
  
  
  
  
  rule "home takes CompAck"
    cack[n]
  ==>
  begin
    assert trk[n].busy & trk[n].ackOwed "unexpected CompAck";
    trk[n].ackOwed := false;
    cack[n] := false;
    settle();
  end;

  rule "home takes WriteData"
    wdat[n].v
  ==>
  begin
    assert trk[n].busy & trk[n].dreq & !trk[n].din "unexpected WriteData";
    trk[n].din := true;
    trk[n].wd := wdat[n].d;
    undefine wdat[n];
    wdat[n].v := false;
    settle();
  end;

endruleset;

-- snoop responses to a tracker or the eviction entry
ruleset a: Agent; x: Addr do
  rule "home takes snoop response"
    srsp[a][x].v
  ==>
  begin
    if srsp[a][x].ev then
      assert evb.busy & evb.started & evb.addr = x & evb.acks > 0 "unexpected snoop response";
      evb.acks := evb.acks - 1;
      if srsp[a][x].hasData then evb.rec := true; evb.rd := srsp[a][x].d; endif;
    else
      assert trk[srsp[a][x].tn].busy & trk[srsp[a][x].tn].acks > 0 "unexpected snoop response";
      trk[srsp[a][x].tn].acks := trk[srsp[a][x].tn].acks - 1;
      if srsp[a][x].fwd then trk[srsp[a][x].tn].fwdOk := true; endif;
      if srsp[a][x].hasData then
        trk[srsp[a][x].tn].rec := true;
        trk[srsp[a][x].tn].rd := srsp[a][x].d;
      endif;
    endif;
    undefine srsp[a][x];
    srsp[a][x].v := false;
    settle();
  end;
endruleset;

-- back-invalidation once the eviction entry heads its chain


-- ------------------------------------------------------------------
-- Properties
-- ------------------------------------------------------------------

invariant "single writer or multiple readers"
  forall x: Addr do
    forall a: Agent do
      (ag[a].cs[x] = CE | ag[a].cs[x] = CM)
      -> forall b: Agent do b = a | ag[b].cs[x] = CI endforall
    endforall
    & forall a: Agent do
      ag[a].cs[x] = CO -> forall b: Agent do b = a | ag[b].cs[x] != CO endforall
    endforall
  endforall;

invariant "every valid copy holds the latest value"
  forall x: Addr do
    forall a: Agent do
      ag[a].cs[x] != CI -> fresh(ag[a].d[x])
    endforall
  endforall;

invariant "every valid line is covered"
  forall x: Addr do
    forall a: Agent do
      ag[a].cs[x] != CI ->
        ((sfv & sftag = x & inEntry(sf, a))
         | (evb.busy & evb.addr = x & inEntry(evb.e, a))
         | (snp[a][x].v & snp[a][x].op != SSF & snp[a][x].op != SOF)
         | exists t: Node do trk[t].busy & trk[t].addr = x & trk[t].snp2 & trk[t].own2 = a endexists)
    endforall
  endforall;

liveness "the home can always drain"
  forall t: Node do !trk[t].busy endforall & !evb.busy;
