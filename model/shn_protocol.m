-- Home node protocol, message level

-- Three caching agents and one I/O agent with two request slots share two
-- lines. The filter holds a single entry, so the two lines collide and an
-- allocation evicts the other line's entry. The sharer field is one pointer
-- that overflows to a coarse bit covering every caching agent. Every
-- message class has its own slot, so delivery order is free.
--
-- Caching agents and lines are scalarsets, so symmetric states are stored
-- once. The I/O slots are ordered and stay a range.
--
-- Data is kept as one freshness bit per line: a write marks the writer's
-- copy fresh and every other copy, message and memory stale. A check that
-- data is the latest value is then a check that it is fresh. A partial
-- write or an atomic must merge over a fresh line.

const
  NumAg: 3;
  NumIo: 2;
  NumAddr: 2;
  MaxChain: 6;
  -- size cuts, all off in the full model
  MaxBusy: NumAg + NumIo;
  MaxPend: NumAg + NumIo;
  IoOn: true;
  IoReadSlot0: false;
  NoCleanUnique: false;

type
  Agent: scalarset(NumAg);
  IoSlot: 0..NumIo-1;
  Addr: scalarset(NumAddr);
  Line: boolean;
  Count: 0..NumAg;
  ChainPos: 0..MaxChain;

  CState: enum { CI, CS, CE, CO, CM };
  DState: enum { SfI, SfS, SfE, SfO };
  Op: enum { RS, RU, CU, RO, WB, EV, WF, WP, AT };
  SnpOp: enum { SSF, SUF, SOF, SINV, SCI };
  WhoKind: enum { WAg, WIo, WEv };

  -- a requester's tracker, or the eviction entry
  Who: record
    k: WhoKind;
    a: Agent;
    s: IoSlot;
  end;

  Entry: record
    st: DState;
    owner: Agent;
    ptrv: boolean;
    ptr: Agent;
    coarse: boolean;
  end;

  SnpMsg: record
    v: boolean;
    op: SnpOp;
    ev: boolean;
    tn: Who;
  end;

  SnpRspMsg: record
    v: boolean;
    hasData: boolean;
    fwd: boolean;
    d: Line;
    ev: boolean;
    tn: Who;
  end;

  DataMsg: record
    v: boolean;
    isData: boolean;
    st: CState;
    d: Line;
  end;

  -- requester state with its own message slots
  AgRec: record
    cs: array [Addr] of CState;
    d: array [Addr] of Line;
    pend: boolean;
    pop: Op;
    pa: Addr;
    wbs: CState;
    wbd: Line;
    reqv: boolean;
    hr: DataMsg;
    cack: boolean;
  end;

  IoRec: record
    pend: boolean;
    pop: Op;
    pa: Addr;
    accepted: boolean;
    reqv: boolean;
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
    n: ChainPos;
    q: array [0..MaxChain-1] of Who;
  end;

var
  ag: array [Agent] of AgRec;
  io: array [IoSlot] of IoRec;
  at: array [Agent] of Trk;
  it: array [IoSlot] of Trk;
  sfv: boolean;
  sftag: Addr;
  sf: Entry;
  evb: EvRec;
  chain: array [Addr] of ChainRec;
  mem: array [Addr] of Line;
  snp: array [Agent] of array [Addr] of SnpMsg;
  srsp: array [Agent] of array [Addr] of SnpRspMsg;

-- ------------------------------------------------------------------
-- Helpers
-- ------------------------------------------------------------------

function whoAg(a: Agent): Who;
var w: Who;
begin
  undefine w;
  w.k := WAg;
  w.a := a;
  return w;
end;

function whoIo(s: IoSlot): Who;
var w: Who;
begin
  undefine w;
  w.k := WIo;
  w.s := s;
  return w;
end;

function whoEv(): Who;
var w: Who;
begin
  undefine w;
  w.k := WEv;
  return w;
end;

function sameWho(p: Who; q: Who): boolean;
begin
  if p.k != q.k then return false; endif;
  if p.k = WAg then return p.a = q.a; endif;
  if p.k = WIo then return p.s = q.s; endif;
  return true;
end;

function trkOf(w: Who): Trk;
begin
  if w.k = WAg then return at[w.a]; endif;
  return it[w.s];
end;

function hasOwner(e: Entry): boolean;
begin
  return e.st = SfE | e.st = SfO;
end;

function inShr(e: Entry; a: Agent): boolean;
begin
  if e.st = SfI then return false; endif;
  if e.coarse then return true; endif;
  if !e.ptrv then return false; endif;
  return e.ptr = a;
end;

function inEntry(e: Entry; a: Agent): boolean;
begin
  if hasOwner(e) then
    if e.owner = a then return true; endif;
  endif;
  return inShr(e, a);
end;

function isOwner(e: Entry; a: Agent): boolean;
begin
  if !hasOwner(e) then return false; endif;
  return e.owner = a;
end;

function precise(e: Entry; a: Agent): boolean;
begin
  if e.st = SfI | e.coarse | !e.ptrv then return false; endif;
  return e.ptr = a;
end;

function shrEmpty(e: Entry): boolean;
begin
  return !e.coarse & !e.ptrv;
end;

procedure clrShr(var e: Entry);
begin
  e.coarse := false;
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
  if e.coarse then return; endif;
  if !e.ptrv then
    e.ptrv := true;
    e.ptr := a;
  elsif e.ptr != a then
    -- overflow to coarse
    cover "sharer pointer overflows to coarse" true; -- agents2
    e.coarse := true;
    e.ptrv := false;
    undefine e.ptr;
  endif;
end;

procedure remShr(var e: Entry; a: Agent);
begin
  if precise(e, a) then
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

procedure sendSnp(a: Agent; x: Addr; o: SnpOp; tn: Who);
begin
  assert !snp[a][x].v "two snoops to one agent and line";
  snp[a][x].v := true;
  snp[a][x].op := o;
  snp[a][x].ev := tn.k = WEv;
  if tn.k = WEv then undefine snp[a][x].tn; else snp[a][x].tn := tn; endif;
end;

-- SnpInv to every sharer but the requester and the owner
procedure invShr(e: Entry; x: Addr; tn: Who; var n: Count);
begin
  for a: Agent do
    if inShr(e, a) & !(tn.k = WAg & tn.a = a) & !isOwner(e, a) then
      sendSnp(a, x, SINV, tn);
      n := n + 1;
    endif;
  endfor;
end;

procedure putData(var m: DataMsg; isData: boolean; st: CState; d: Line);
begin
  assert !m.v "two data messages in one slot";
  m.v := true;
  m.isData := isData;
  m.st := st;
  if isData then m.d := d; else undefine m.d; endif;
end;

-- Take an answer at the requester. Nothing can reach a reading agent on
-- its line before its CompAck, so its answer is taken at once; Comp for a
-- WriteBack or Evict waits in a slot, because the next transaction on the
-- line can snoop the agent before it arrives.
procedure sendHome(w: Who; isData: boolean; st: CState; d: Line);
var x: Addr;
begin
  if w.k = WIo then
    assert io[w.s].pend "response with no request";
    if io[w.s].pop = RO | io[w.s].pop = AT then
      assert isData "read answered without data";
    else
      assert !isData "write answered with data";
    endif;
    io[w.s].pend := false;
    undefine io[w.s].pop;
    undefine io[w.s].pa;
    undefine io[w.s].accepted;
    return;
  endif;
  assert ag[w.a].pend "response with no request";
  x := ag[w.a].pa;
  switch ag[w.a].pop
  case RS, RU, CU:
    if isData then
      assert st != CI "read granted nothing";
      ag[w.a].d[x] := d;
    else
      assert ag[w.a].pop = CU "Comp without data for a read";
      assert ag[w.a].cs[x] = CS "CleanUnique requester lost its copy";
    endif;
    ag[w.a].cs[x] := st;
    ag[w.a].cack := true;
    ag[w.a].pend := false;
    undefine ag[w.a].pop;
    undefine ag[w.a].pa;
  case WB, EV:
    assert !isData "data for a WriteBack";
    putData(ag[w.a].hr, isData, st, d);
  else
    error "unexpected response";
  endswitch;
end;

procedure clrData(var m: DataMsg);
begin
  undefine m;
  m.v := false;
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

procedure pushChain(x: Addr; w: Who);
begin
  assert chain[x].n < MaxChain "chain overflow";
  chain[x].q[chain[x].n] := w;
  chain[x].n := chain[x].n + 1;
end;

function isHead(x: Addr; w: Who): boolean;
begin
  if chain[x].n = 0 then return false; endif;
  return sameWho(chain[x].q[0], w);
end;

-- eviction goes behind a head that has looked up, else at the head
procedure insertEvict(x: Addr);
var pos: ChainPos; head: Trk;
begin
  assert chain[x].n < MaxChain "chain overflow";
  pos := 0;
  if chain[x].n > 0 then
    if chain[x].q[0].k != WEv then
      head := trkOf(chain[x].q[0]);
      if head.looked then pos := 1; endif;
    endif;
  endif;
  for i: 0..MaxChain-1 do
    if MaxChain-1-i > pos & MaxChain-1-i <= chain[x].n then
      chain[x].q[MaxChain-1-i] := chain[x].q[MaxChain-2-i];
    endif;
  endfor;
  chain[x].q[pos] := whoEv();
  cover "eviction placed behind a looked-up transaction" pos = 1; -- evict
  chain[x].n := chain[x].n + 1;
end;

procedure freeTrk(var t: Trk);
begin
  undefine t;
  t.busy := false;
end;

function fresh(d: Line): boolean;
begin
  return d;
end;

-- line x was written: every other copy of it is stale now
procedure staleTrk(var t: Trk; x: Addr);
begin
  if t.busy then
    if t.addr = x then
      if t.din & t.op = WB then t.wd := false; endif;
      if t.rec then t.rd := false; endif;
    endif;
  endif;
end;

procedure staleAll(x: Addr);
begin
  mem[x] := false;
  for a: Agent do
    if ag[a].cs[x] != CI then ag[a].d[x] := false; endif;
    if srsp[a][x].v & srsp[a][x].hasData then srsp[a][x].d := false; endif;
    if ag[a].pend then
      if ag[a].pa = x & (ag[a].pop = WB | ag[a].pop = EV) then ag[a].wbd := false; endif;
    endif;
    staleTrk(at[a], x);
  endfor;
  for s: IoSlot do
    staleTrk(it[s], x);
  endfor;
  if evb.busy then
    if evb.addr = x & evb.rec then evb.rd := false; endif;
  endif;
end;

function busyCount(): 0..NumAg+NumIo;
var n: 0..NumAg+NumIo;
begin
  n := 0;
  for a: Agent do
    if at[a].busy then n := n + 1; endif;
  endfor;
  for s: IoSlot do
    if it[s].busy then n := n + 1; endif;
  endfor;
  return n;
end;

-- requests issued and not yet answered, over every requester
function pendCount(): 0..NumAg+NumIo;
var n: 0..NumAg+NumIo;
begin
  n := 0;
  for a: Agent do
    if ag[a].pend then n := n + 1; endif;
  endfor;
  for s: IoSlot do
    if io[s].pend then n := n + 1; endif;
  endfor;
  return n;
end;

function allocates(o: Op): boolean;
begin
  return o = RS | o = RU | o = CU;
end;

-- ------------------------------------------------------------------
-- Home actions. Every action but a lookup is taken as soon as it is
-- enabled. Lookups of the two lines meet in the filter, so when both
-- lines have a lookup ready a rule chooses which goes first.
-- ------------------------------------------------------------------

function canLookup(w: Who): boolean;
var t: Trk;
begin
  t := trkOf(w);
  if !t.busy then return false; endif;
  if t.looked then return false; endif;
  if !isHead(t.addr, w) then return false; endif;
  -- an allocation waits for a free eviction entry
  if allocates(t.op) & sfv & evb.busy then
    if sftag != t.addr then return false; endif;
  endif;
  return true;
end;

procedure lookup(var t: Trk; w: Who);
var x: Addr; e: Entry; r: Agent; isAg: boolean; hit: boolean; cnt: Count;
begin
  x := t.addr;
  if evb.busy then
    assert evb.addr != x "lookup of a line under eviction";
  endif;
  hit := false;
  if sfv then hit := sftag = x; endif;
  if hit then e := sf; else clrEntry(e); endif;
  cnt := 0;
  t.looked := true;
  isAg := w.k = WAg;
  if isAg then r := w.a; else undefine r; endif;

  -- a recorded owner reading again has dropped a clean E line; a
  -- WriteBack or Evict from the owner must still see it as owner
  if isAg & allocates(t.op) then
    if isOwner(e, r) then remOwner(e); endif;
  endif;

  -- allocate, moving a victim to the eviction buffer
  if allocates(t.op) & !hit then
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

  switch t.op
  case RS:
    if e.st = SfI then
      t.memRd := true; t.grant := CE;
      clrEntry(e); e.st := SfE; e.owner := r;
    elsif e.st = SfS then
      t.memRd := true; t.grant := CS;
      addShr(e, r);
    else
      sendSnp(e.owner, x, SSF, w); cnt := 1;
      t.fwdExp := true; t.grant := CS;
      e.st := SfO; addShr(e, r);
    endif;
  case RU, CU:
    if t.op = CU then cover "CleanUnique converted after losing its copy" !precise(e, r); endif; -- agents2
    if t.op = CU & precise(e, r) then
      invShr(e, x, w, cnt);
      if hasOwner(e) then
        sendSnp(e.owner, x, SINV, w); cnt := cnt + 1;
        t.grant := CM;
      else
        t.grant := CE;
      endif;
      t.owesRsp := true;
    elsif e.st = SfI | e.st = SfS then
      invShr(e, x, w, cnt);
      t.memRd := true; t.grant := CE;
    elsif e.st = SfE then
      sendSnp(e.owner, x, SUF, w); cnt := 1;
      t.fwdExp := true; t.grant := CE;
    else
      invShr(e, x, w, cnt);
      if cnt = 0 then
        sendSnp(e.owner, x, SUF, w); cnt := 1;
      else
        t.snp2 := true; t.own2 := e.owner;
        cover "sharers invalidated ahead of the owner" true; -- agents3
      endif;
      t.fwdExp := true; t.grant := CE;
    endif;
    clrEntry(e); e.st := SfE; e.owner := r;
  case RO:
    t.grant := CI;
    if hasOwner(e) then
      sendSnp(e.owner, x, SOF, w); cnt := 1;
      t.fwdExp := true;
    else
      t.memRd := true;
    endif;
  case WB:
    t.owesRsp := true;
    cover "stale WriteBack" !isOwner(e, r);
    if isOwner(e, r) then
      t.wbPost := true;
      remOwner(e);
    endif;
  case EV:
    t.owesRsp := true;
    if isOwner(e, r) then
      remOwner(e);
    elsif precise(e, r) then
      remShr(e, r);
      if shrEmpty(e) then
        if e.st = SfS then clrEntry(e); else e.st := SfE; endif;
      endif;
    endif;
  case WF, WP, AT:
    invShr(e, x, w, cnt);
    if hasOwner(e) then
      if t.op = WF then
        sendSnp(e.owner, x, SINV, w);
      else
        sendSnp(e.owner, x, SCI, w);
      endif;
      cnt := cnt + 1;
    endif;
    t.owesRsp := true;
    clrEntry(e);
  endswitch;
  t.acks := cnt;

  -- write the final state
  if sfv then
    if sftag = x then
      if e.st = SfI then
        sfv := false; undefine sftag; clrEntry(sf);
      else
        sf := e;
      endif;
    endif;
  endif;
end;

-- CompAck for an answer from the home reaches it at once; only CompAck after
-- forwarded data races the owner's snoop response
procedure ackAtOnce(var t: Trk; w: Who);
begin
  if w.k = WAg then
    if ag[w.a].cack then
      ag[w.a].cack := false;
      t.ackOwed := false;
    endif;
  endif;
end;

procedure finalResponse(var t: Trk; w: Who);
var x: Addr; line: Line; old: Line;
begin
  x := t.addr;
  undefine line;
  switch t.op
  case WB:
    if t.wbPost then
      assert fresh(t.wd) "written-back data is not the latest";
      mem[x] := t.wd;
    endif;
    sendHome(w, false, CI, line);
  case EV:
    sendHome(w, false, CI, line);
  case CU:
    sendHome(w, false, t.grant, line);
    ackAtOnce(t, w);
  case WF:
    staleAll(x);
    mem[x] := true;
    sendHome(w, false, CI, line);
  case WP:
    cover "partial write merged over recalled data" t.rec; -- io
    if t.rec then line := t.rd; else line := mem[x]; endif;
    assert fresh(line) "partial write merged over stale data";
    staleAll(x);
    mem[x] := true;
    undefine line;
    sendHome(w, false, CI, line);
  case AT:
    cover "atomic on recalled data" t.rec; -- io
    if t.rec then old := t.rd; else old := mem[x]; endif;
    assert fresh(old) "atomic read stale data";
    sendHome(w, true, CI, old);
    staleAll(x);
    mem[x] := true;
  endswitch;
  t.owesRsp := false;
  t.committed := true;
  -- the other write of the stream may commit now
  if t.op = WF | t.op = WP then
    for o: IoSlot do
      if w.k = WIo then
        if o != w.s & it[o].busy then it[o].older := false; endif;
      endif;
    endfor;
  endif;
end;

-- one enabled action of a tracker other than its lookup
procedure stepTracker(var t: Trk; w: Who; var progress: boolean);
var x: Addr;
begin
  if !t.busy then return; endif;
  if !t.looked then return; endif;
  x := t.addr;
  if t.snp2 & t.acks = 0 then
    sendSnp(t.own2, x, SUF, w);
    t.acks := 1;
    t.snp2 := false;
    undefine t.own2;
    progress := true;
    return;
  endif;
  if t.fwdExp & !t.snp2 & t.acks = 0 then
    t.fwdExp := false;
    if !t.fwdOk then t.memRd := true; endif;
    progress := true;
    return;
  endif;
  if t.memRd & !t.snp2 & !t.fwdExp & t.acks = 0 then
    assert fresh(mem[x]) "memory stale when read";
    sendHome(w, true, t.grant, mem[x]);
    t.memRd := false;
    ackAtOnce(t, w);
    progress := true;
    return;
  endif;
  if t.owesRsp & t.acks = 0 & (!t.dreq | t.din) & !((t.op = WF | t.op = WP) & t.older) then
    finalResponse(t, w);
    progress := true;
    return;
  endif;
  if t.acks = 0 & !t.snp2 & !t.fwdExp & !t.memRd & !t.owesRsp & !t.ackOwed & (!t.dreq | t.din) then
    assert isHead(x, w) "completing tracker is not head";
    popChain(x);
    freeTrk(t);
    progress := true;
  endif;
end;

-- one enabled action of the eviction entry
procedure stepEvict(var progress: boolean);
var cnt: Count; x: Addr;
begin
  if !evb.busy then return; endif;
  x := evb.addr;
  if !evb.started & isHead(x, whoEv()) then
    cnt := 0;
    invShr(evb.e, x, whoEv(), cnt);
    if hasOwner(evb.e) then
      sendSnp(evb.e.owner, x, SCI, whoEv());
      cnt := cnt + 1;
    endif;
    evb.acks := cnt;
    cover "back-invalidation snoops a holder" cnt > 0; -- evict
    evb.started := true;
    progress := true;
    return;
  endif;
  if evb.started & evb.acks = 0 then
    if evb.rec then
      assert fresh(evb.rd) "recalled data is not the latest";
      mem[x] := evb.rd;
    endif;
    popChain(x);
    undefine evb;
    evb.busy := false;
    progress := true;
  endif;
end;

-- a lookup is taken at once when it is the only one ready
procedure lookupAlone(var progress: boolean);
var n: 0..NumAg+NumIo; a0: Agent; s0: IoSlot; isAg: boolean;
begin
  n := 0;
  undefine a0;
  undefine s0;
  isAg := false;
  for a: Agent do
    if canLookup(whoAg(a)) then n := n + 1; a0 := a; isAg := true; endif;
  endfor;
  for s: IoSlot do
    if canLookup(whoIo(s)) then n := n + 1; s0 := s; endif;
  endfor;
  if n != 1 then return; endif;
  if isAg then lookup(at[a0], whoAg(a0)); else lookup(it[s0], whoIo(s0)); endif;
  progress := true;
end;

-- run home actions to a fixpoint
procedure settle();
var progress: boolean;
begin
  progress := true;
  while progress do
    progress := false;
    for a: Agent do
      stepTracker(at[a], whoAg(a), progress);
    endfor;
    for s: IoSlot do
      stepTracker(it[s], whoIo(s), progress);
    endfor;
    stepEvict(progress);
    lookupAlone(progress);
  end;
end;

procedure acceptReq(var t: Trk; w: Who; o: Op; x: Addr);
begin
  undefine t;
  t.busy := true;
  t.op := o;
  t.addr := x;
  t.looked := false;
  t.acks := 0;
  t.snp2 := false;
  t.fwdExp := false;
  t.fwdOk := false;
  t.memRd := false;
  t.owesRsp := false;
  t.wbPost := false;
  t.din := false;
  t.rec := false;
  -- CompAck can overtake the forwarding owner's snoop response
  t.ackOwed := w.k = WAg & allocates(o);
  t.dreq := o = WB | o = WF | o = WP;
  t.older := false;
  t.committed := false;
  pushChain(x, w);
end;

-- ------------------------------------------------------------------
-- Start state
-- ------------------------------------------------------------------

startstate
begin
  undefine ag;
  undefine io;
  undefine at;
  undefine it;
  undefine evb;
  undefine chain;
  undefine snp;
  undefine srsp;
  undefine sf;
  undefine sftag;
  for a: Agent do
    for x: Addr do
      ag[a].cs[x] := CI;
      snp[a][x].v := false;
      srsp[a][x].v := false;
    endfor;
    ag[a].pend := false;
    ag[a].reqv := false;
    clrData(ag[a].hr);
    ag[a].cack := false;
    at[a].busy := false;
  endfor;
  for s: IoSlot do
    io[s].pend := false;
    io[s].reqv := false;
    it[s].busy := false;
  endfor;
  for x: Addr do
    chain[x].n := 0;
    mem[x] := true;
  endfor;
  sfv := false;
  clrEntry(sf);
  evb.busy := false;
end;

-- snoop responses to a tracker or the eviction entry
procedure takeSnpRsp(a: Agent; x: Addr);
var w: Who;
begin
  if srsp[a][x].ev then
    assert evb.busy & evb.started & evb.addr = x & evb.acks > 0 "unexpected snoop response";
    evb.acks := evb.acks - 1;
    if srsp[a][x].hasData then evb.rec := true; evb.rd := srsp[a][x].d; endif;
  else
    w := srsp[a][x].tn;
    if w.k = WAg then
      assert at[w.a].busy & at[w.a].acks > 0 "unexpected snoop response";
      at[w.a].acks := at[w.a].acks - 1;
      if srsp[a][x].fwd then at[w.a].fwdOk := true; endif;
      if srsp[a][x].hasData then at[w.a].rec := true; at[w.a].rd := srsp[a][x].d; endif;
    else
      assert it[w.s].busy & it[w.s].acks > 0 "unexpected snoop response";
      it[w.s].acks := it[w.s].acks - 1;
      if srsp[a][x].fwd then it[w.s].fwdOk := true; endif;
      if srsp[a][x].hasData then it[w.s].rec := true; it[w.s].rd := srsp[a][x].d; endif;
    endif;
  endif;
  undefine srsp[a][x];
  srsp[a][x].v := false;
end;

-- ------------------------------------------------------------------
-- Caching agents
-- ------------------------------------------------------------------

procedure issue(a: Agent; o: Op; x: Addr);
begin
  assert pendCount() < MaxPend "issue over the request limit";
  ag[a].pend := true;
  ag[a].pop := o;
  ag[a].pa := x;
  ag[a].reqv := true;
end;

ruleset a: Agent; x: Addr do

  rule "issue ReadShared"
    pendCount() < MaxPend & !ag[a].pend & ag[a].cs[x] = CI
  ==>
  begin
    issue(a, RS, x);
  end;

  rule "issue ReadUnique"
    pendCount() < MaxPend & !ag[a].pend & (ag[a].cs[x] = CI | ag[a].cs[x] = CS)
  ==>
  begin
    issue(a, RU, x);
  end;

  rule "issue CleanUnique"
    !NoCleanUnique & pendCount() < MaxPend & !ag[a].pend & ag[a].cs[x] = CS
  ==>
  begin
    issue(a, CU, x);
  end;

  rule "issue WriteBack"
    pendCount() < MaxPend & !ag[a].pend & (ag[a].cs[x] = CM | ag[a].cs[x] = CO)
  ==>
  begin
    issue(a, WB, x);
    ag[a].wbs := ag[a].cs[x];
    ag[a].wbd := ag[a].d[x];
    ag[a].cs[x] := CI;
    undefine ag[a].d[x];
  end;

  rule "issue Evict"
    pendCount() < MaxPend & !ag[a].pend & ag[a].cs[x] = CE
  ==>
  begin
    issue(a, EV, x);
    ag[a].wbs := CE;
    ag[a].wbd := ag[a].d[x];
    ag[a].cs[x] := CI;
    undefine ag[a].d[x];
  end;

  -- a CleanUnique requester keeps its copy until the answer
  rule "silent drop"
    (ag[a].cs[x] = CS | ag[a].cs[x] = CE)
    & !(ag[a].pend & ag[a].pop = CU & ag[a].pa = x)
  ==>
  begin
    ag[a].cs[x] := CI;
    undefine ag[a].d[x];
  end;

  -- a store to an M line changes nothing the model sees
  rule "store"
    ag[a].cs[x] = CE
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
  var st: CState; d: Line; wbuf: boolean; dest: Who;
  begin
    assert !srsp[a][x].v "snoop response slot busy";
    wbuf := false;
    if ag[a].pend then
      wbuf := (ag[a].pop = WB | ag[a].pop = EV) & ag[a].pa = x;
    endif;
    undefine d;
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
        dest := snp[a][x].tn;
        srsp[a][x].fwd := true;
        if snp[a][x].op = SSF then
          sendHome(dest, true, CS, d);
          st := CO;
        elsif snp[a][x].op = SUF then
          if st = CE then sendHome(dest, true, CE, d); else sendHome(dest, true, CM, d); endif;
          st := CI;
        else
          sendHome(dest, true, CI, d);
          cover "ReadOnce served by the owner" true; -- io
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
    if wbuf then cover "WriteBack crossing a forwarding snoop" srsp[a][x].fwd & ag[a].pop = WB; endif;
    if wbuf then cover "Evict crossing a forwarding snoop" srsp[a][x].fwd & ag[a].pop = EV; endif;
    if wbuf then
      ag[a].wbs := st;
    else
      ag[a].cs[x] := st;
      if st = CI then undefine ag[a].d[x]; endif;
    endif;
    undefine snp[a][x];
    snp[a][x].v := false;
    -- only a response after forwarded data can be overtaken by CompAck
    if !srsp[a][x].fwd then
      takeSnpRsp(a, x);
      settle();
    endif;
  end;

endruleset;

ruleset a: Agent do

  rule "Comp to agent"
    ag[a].hr.v
  ==>
  begin
    assert ag[a].pend & (ag[a].pop = WB | ag[a].pop = EV) "Comp with no WriteBack or Evict";
    clrData(ag[a].hr);
    ag[a].pend := false;
    undefine ag[a].pop;
    undefine ag[a].pa;
    undefine ag[a].wbs;
    undefine ag[a].wbd;
  end;

  -- DataReq and the WriteData that answers it
  rule "WriteData to home"
    at[a].busy & at[a].dreq & !at[a].din
  ==>
  begin
    assert ag[a].pend & ag[a].pop = WB "DataReq without WriteBack";
    at[a].din := true;
    at[a].wd := ag[a].wbd;
    settle();
  end;

  -- one tracker per requester: a new request waits for the last to free
  rule "home accepts request"
    ag[a].reqv & !at[a].busy & busyCount() < MaxBusy
  ==>
  begin
    acceptReq(at[a], whoAg(a), ag[a].pop, ag[a].pa);
    ag[a].reqv := false;
    settle();
  end;

  rule "home takes CompAck"
    ag[a].cack
  ==>
  begin
    assert at[a].busy & at[a].ackOwed "unexpected CompAck";
    cover "CompAck ahead of the forwarding owner's snoop response" at[a].acks > 0; -- agents2
    at[a].ackOwed := false;
    ag[a].cack := false;
    settle();
  end;

  rule "home looks up"
    canLookup(whoAg(a))
  ==>
  begin
    lookup(at[a], whoAg(a));
    settle();
  end;

endruleset;

-- ------------------------------------------------------------------
-- I/O agent, two request slots of one stream
-- ------------------------------------------------------------------

procedure ioIssue(s: IoSlot; o: Op; x: Addr);
begin
  assert pendCount() < MaxPend "issue over the request limit";
  io[s].pend := true;
  io[s].pop := o;
  io[s].pa := x;
  io[s].accepted := false;
  io[s].reqv := true;
end;

ruleset s: IoSlot; x: Addr do

  rule "io ReadOnce"
    IoOn & pendCount() < MaxPend & !io[s].pend & !(IoReadSlot0 & s != 0)
  ==>
  begin
    ioIssue(s, RO, x);
  end;

  rule "io Atomic"
    IoOn & pendCount() < MaxPend & !io[s].pend & !(IoReadSlot0 & s != 0)
  ==>
  begin
    ioIssue(s, AT, x);
  end;

  -- a write goes only once every earlier one was accepted
  ruleset full: boolean do
    rule "io write"
      IoOn & pendCount() < MaxPend & !io[s].pend
      & forall o: IoSlot do o = s | !io[o].pend | io[o].accepted endforall
    ==>
    begin
      if full then ioIssue(s, WF, x); else ioIssue(s, WP, x); endif;
    end;
  endruleset;

endruleset;

ruleset s: IoSlot do

  rule "io WriteData to home"
    it[s].busy & it[s].dreq & !it[s].din
  ==>
  begin
    assert io[s].pend & (io[s].pop = WF | io[s].pop = WP) "DataReq without a write";
    it[s].din := true;
    it[s].wd := true;
    settle();
  end;

  rule "home accepts io request"
    io[s].reqv & !it[s].busy & busyCount() < MaxBusy
  ==>
  begin
    acceptReq(it[s], whoIo(s), io[s].pop, io[s].pa);
    -- an older write of the stream still to commit
    if it[s].op = WF | it[s].op = WP then
      for o: IoSlot do
        if o != s & it[o].busy then
          if (it[o].op = WF | it[o].op = WP) & !it[o].committed then it[s].older := true; endif;
        endif;
      endfor;
    endif;
    cover "write accepted behind an older write of the stream" it[s].older; -- io
    io[s].accepted := true;
    io[s].reqv := false;
    settle();
  end;

  rule "home looks up io"
    canLookup(whoIo(s))
  ==>
  begin
    lookup(it[s], whoIo(s));
    settle();
  end;

endruleset;

ruleset a: Agent; x: Addr do
  rule "home takes snoop response"
    srsp[a][x].v
  ==>
  begin
    takeSnpRsp(a, x);
    settle();
  end;
endruleset;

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
         | exists b: Agent do
             at[b].busy & at[b].addr = x & at[b].snp2 & at[b].own2 = a
           endexists)
    endforall
  endforall;

liveness "the home can always drain"
  (forall a: Agent do !at[a].busy endforall)
  & (forall s: IoSlot do !it[s].busy endforall)
  & !evb.busy;
