-- Ingress retry and grant rules

const
  NumAg: 3;
  NumSlot: 1;
  NumClass: 1;
  NumShared: 1;
  BufDepth: 2;
  MaxNoRetry: 1;

  -- Set false for the rule that counted promises replaced, where a grant
  -- binds one tracker and a request that is never retried takes only a free
  -- tracker that no grant holds
  CountedGrants: true;

  -- Set false to make a request that is never retried wait for an available
  -- tracker instead of taking one that a grant counts on
  NoRetryOverPromise: true;

  NumTrk: NumClass + NumShared;
  Shared: NumClass;

type
  Agent: scalarset(NumAg);
  Slot: 0..NumSlot-1;
  Class: 0..NumClass-1;
  Trk: 0..NumTrk-1;
  Pool: 0..NumClass;
  SlotCount: 0..NumSlot;
  TrkCount: 0..NumTrk;
  Signed: -NumTrk..NumTrk;
  BufPos: 0..BufDepth;
  WaitPos: 0..NumAg;
  NoRetryCount: 0..NumAg * NumSlot;

  Kind: enum { NewReq, Resend, NoRetry };
  ReqState: enum { Idle, Sent, AckOnLink, Retried, Resent };
  TrkState: enum { Free, Busy, Grantable };

  -- hold and claim belong to the old rule, over to counted promises
  Tracker: record
    st: TrkState;
    hold: boolean;
    holdAg: Agent;
    holdCls: Class;
    claim: boolean;
    over: boolean;
  end;

  Entry: record
    ag: Agent;
    slot: Slot;
    cls: Class;
    kind: Kind;
    trk: Trk;
  end;

  Request: record
    st: ReqState;
    cls: Class;
    kind: Kind;
  end;

  AgRec: record
    req: array [Slot] of Request;
    grantOnLink: array [Class] of SlotCount;
    grantHeld: array [Class] of SlotCount;
  end;

  WaitQueue: record
    n: WaitPos;
    q: array [0..NumAg-1] of Agent;
  end;

var
  ag: array [Agent] of AgRec;
  trk: array [Trk] of Tracker;
  buf: array [0..BufDepth-1] of Entry;
  count: BufPos;
  waitq: array [Class] of WaitQueue;
  retries: array [Class] of array [Agent] of SlotCount;
  granted: array [Class] of array [Agent] of array [Pool] of SlotCount;
  promised: array [Pool] of TrkCount;

-- ------------------------------------------------------------------
-- Helpers
-- ------------------------------------------------------------------

function poolOf(t: Trk): Pool;
begin
  if t < NumClass then return t; endif;
  return Shared;
end;

function poolSize(p: Pool): TrkCount;
begin
  if p = Shared then return NumShared; endif;
  return 1;
end;

function mayUse(p: Pool; k: Class): boolean;
begin
  return p = Shared | p = k;
end;

-- free and held by no grant
function isFree(t: Trk): boolean;
begin
  return trk[t].st = Free & !trk[t].hold;
end;

function freeIn(p: Pool): TrkCount;
var n: TrkCount;
begin
  n := 0;
  for t: Trk do
    if poolOf(t) = p & isFree(t) then n := n + 1; endif;
  endfor;
  return n;
end;

function firstFreeIn(p: Pool): Trk;
begin
  for t: Trk do
    if poolOf(t) = p & isFree(t) then return t; endif;
  endfor;
  error "no free tracker in the pool";
end;

-- free or reported grantable, so it completes with no further request
function readyIn(p: Pool): TrkCount;
var n: TrkCount;
begin
  n := 0;
  for t: Trk do
    if poolOf(t) = p & trk[t].st != Busy then n := n + 1; endif;
  endfor;
  return n;
end;

function overIn(p: Pool): TrkCount;
var n: TrkCount;
begin
  n := 0;
  for t: Trk do
    if poolOf(t) = p & trk[t].over then n := n + 1; endif;
  endfor;
  return n;
end;

function availIn(p: Pool): Signed;
begin
  return readyIn(p) - promised[p];
end;

-- old rule: a tracker that a grant may bind
function candidate(t: Trk): boolean;
begin
  return !trk[t].hold & trk[t].st != Busy;
end;

function sharedCandidate(): boolean;
begin
  for t: Trk do
    if poolOf(t) = Shared & candidate(t) then return true; endif;
  endfor;
  return false;
end;

function waiting(k: Class): boolean;
begin
  return waitq[k].n > 0;
end;

function anyWaiting(): boolean;
begin
  for k: Class do
    if waiting(k) then return true; endif;
  endfor;
  return false;
end;

function topWaiting(): Class;
var top: Class;
begin
  top := 0;
  for k: Class do
    if waiting(k) then top := k; endif;
  endfor;
  return top;
end;

function grantsOf(a: Agent; k: Class): NoRetryCount;
var n: NoRetryCount;
begin
  n := 0;
  for p: Pool do n := n + granted[k][a][p]; endfor;
  return n;
end;

function noRetryInFlight(): NoRetryCount;
var n: NoRetryCount;
begin
  n := 0;
  for a: Agent do
    for s: Slot do
      if ag[a].req[s].st = Sent & ag[a].req[s].kind = NoRetry then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function requestsIn(a: Agent; k: Class; st: ReqState): NoRetryCount;
var n: NoRetryCount;
begin
  n := 0;
  for s: Slot do
    if ag[a].req[s].st = st & ag[a].req[s].cls = k then n := n + 1; endif;
  endfor;
  return n;
end;

function queuedIn(k: Class; a: Agent): WaitPos;
var n: WaitPos;
begin
  n := 0;
  for i: 0..NumAg-1 do
    if i < waitq[k].n then
      if waitq[k].q[i] = a then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function grantsOn(p: Pool): NoRetryCount;
var n: NoRetryCount;
begin
  n := 0;
  for a: Agent do
    for k: Class do n := n + granted[k][a][p]; endfor;
  endfor;
  return n;
end;

-- old rule: the head is a request that is never retried and takes a
-- tracker now, which keeps the grant out of that cycle
function noRetryTakes(): boolean;
begin
  return count > 0 & buf[0].kind = NoRetry & (freeIn(Shared) > 0 | freeIn(buf[0].cls) > 0);
end;

procedure pushEntry(e: Entry);
begin
  assert count < BufDepth "REQ buffer overflow";
  buf[count] := e;
  count := count + 1;
end;

procedure popEntry();
begin
  for i: 0..BufDepth-1 do
    if i + 1 < count then buf[i] := buf[i + 1]; endif;
  endfor;
  count := count - 1;
  undefine buf[count];
end;

procedure clearHold(t: Trk);
begin
  trk[t].hold := false;
  trk[t].claim := false;
  undefine trk[t].holdAg;
  undefine trk[t].holdCls;
end;

-- the head takes tracker t and its request is served
procedure allocate(t: Trk);
var e: Entry;
begin
  e := buf[0];
  assert trk[t].st = Free "allocation of a tracker that is not free";
  assert mayUse(poolOf(t), e.cls) "reserved tracker of another class taken";
  trk[t].st := Busy;
  clearHold(t);
  ag[e.ag].req[e.slot].st := Idle;
  undefine ag[e.ag].req[e.slot].cls;
  undefine ag[e.ag].req[e.slot].kind;
  popEntry();
end;

procedure enqueueWaiter(k: Class; a: Agent);
begin
  waitq[k].q[waitq[k].n] := a;
  waitq[k].n := waitq[k].n + 1;
end;

procedure retryHead();
var e: Entry;
begin
  e := buf[0];
  assert e.kind = NewReq "RetryAck to a request that may not be retried";
  ag[e.ag].req[e.slot].st := AckOnLink;
  if retries[e.cls][e.ag] = 0 then enqueueWaiter(e.cls, e.ag); endif;
  retries[e.cls][e.ag] := retries[e.cls][e.ag] + 1;
  popEntry();
end;

-- CreditGrant to the head waiter of class k, counted on pool p
procedure grant(k: Class; p: Pool);
var a: Agent;
begin
  a := waitq[k].q[0];
  for i: 0..NumAg-2 do
    if i + 1 < waitq[k].n then waitq[k].q[i] := waitq[k].q[i + 1]; endif;
  endfor;
  waitq[k].n := waitq[k].n - 1;
  undefine waitq[k].q[waitq[k].n];
  retries[k][a] := retries[k][a] - 1;
  if retries[k][a] > 0 then enqueueWaiter(k, a); endif;
  granted[k][a][p] := granted[k][a][p] + 1;
  ag[a].grantOnLink[k] := ag[a].grantOnLink[k] + 1;
end;

-- ------------------------------------------------------------------
-- Start state
-- ------------------------------------------------------------------

startstate
begin
  for a: Agent do
    for s: Slot do
      ag[a].req[s].st := Idle;
      undefine ag[a].req[s].cls;
      undefine ag[a].req[s].kind;
    endfor;
    for k: Class do
      ag[a].grantOnLink[k] := 0;
      ag[a].grantHeld[k] := 0;
    endfor;
  endfor;
  for t: Trk do
    trk[t].st := Free;
    clearHold(t);
    trk[t].over := false;
  endfor;
  undefine buf;
  count := 0;
  for k: Class do
    waitq[k].n := 0;
    undefine waitq[k].q;
    for a: Agent do
      retries[k][a] := 0;
      for p: Pool do granted[k][a][p] := 0; endfor;
    endfor;
  endfor;
  for p: Pool do promised[p] := 0; endfor;
end;

-- ------------------------------------------------------------------
-- Agents
-- ------------------------------------------------------------------

ruleset a: Agent; s: Slot; k: Class; never: boolean do
  rule "agent sends a request"
    ag[a].req[s].st = Idle & count < BufDepth & (!never | noRetryInFlight() < MaxNoRetry)
  ==>
  var e: Entry;
  begin
    ag[a].req[s].st := Sent;
    ag[a].req[s].cls := k;
    ag[a].req[s].kind := (never ? NoRetry : NewReq);
    undefine e;
    e.ag := a;
    e.slot := s;
    e.cls := k;
    e.kind := ag[a].req[s].kind;
    pushEntry(e);
  end;
endruleset;

ruleset a: Agent; s: Slot do
  rule "agent takes RetryAck"
    ag[a].req[s].st = AckOnLink
  ==>
  begin
    ag[a].req[s].st := Retried;
  end;

  rule "agent resends"
    ag[a].req[s].st = Retried & ag[a].grantHeld[ag[a].req[s].cls] > 0 & count < BufDepth
  ==>
  var e: Entry;
      k: Class;
      found: boolean;
  begin
    k := ag[a].req[s].cls;
    ag[a].grantHeld[k] := ag[a].grantHeld[k] - 1;
    ag[a].req[s].st := Resent;
    undefine e;
    e.ag := a;
    e.slot := s;
    e.cls := k;
    e.kind := Resend;

    -- old rule: claim a bound tracker on arrival, one already freed first
    if !CountedGrants then
      found := false;
      for pass: 0..1 do
        for t: Trk do
          if !found & trk[t].hold & !trk[t].claim & trk[t].holdAg = a & trk[t].holdCls = k
             & (pass = 1 | trk[t].st = Free) then
            found := true;
            trk[t].claim := true;
            e.trk := t;
          endif;
        endfor;
      endfor;
      assert found "resend with no tracker bound to its grant";
    endif;
    pushEntry(e);
  end;
endruleset;

ruleset a: Agent; k: Class do
  rule "agent takes CreditGrant"
    ag[a].grantOnLink[k] > 0
  ==>
  begin
    ag[a].grantOnLink[k] := ag[a].grantOnLink[k] - 1;
    ag[a].grantHeld[k] := ag[a].grantHeld[k] + 1;
  end;
endruleset;

-- ------------------------------------------------------------------
-- Trackers complete with no further request
-- ------------------------------------------------------------------

ruleset t: Trk do
  rule "tracker reported grantable"
    trk[t].st = Busy
  ==>
  begin
    trk[t].st := Grantable;
    trk[t].over := false;
  end;

  rule "tracker released"
    trk[t].st != Free
  ==>
  begin
    cover "resend waits at the head for a free tracker"
      count > 0 & buf[0].kind = Resend & freeIn(Shared) = 0 & freeIn(buf[0].cls) = 0;
    trk[t].st := Free;
    trk[t].over := false;
  end;
endruleset;

-- ------------------------------------------------------------------
-- REQ head
-- ------------------------------------------------------------------

rule "ingress takes or retries a new request"
  count > 0 & buf[0].kind = NewReq
==>
var k: Class;
    sharedOk: boolean;
    reservedOk: boolean;
begin
  k := buf[0].cls;
  sharedOk := freeIn(Shared) > 0 & !anyWaiting();
  reservedOk := freeIn(k) > 0 & !waiting(k);
  if CountedGrants then
    sharedOk := sharedOk & availIn(Shared) > 0;
    reservedOk := reservedOk & availIn(k) > 0;
  endif;
  if sharedOk then
    allocate(firstFreeIn(Shared));
  elsif reservedOk then
    allocate(firstFreeIn(k));
  else
    retryHead();
  endif;
end;

-- old rule: a resend waits for the tracker it claimed
rule "ingress takes a resend on its bound tracker"
  !CountedGrants & count > 0 & buf[0].kind = Resend & trk[buf[0].trk].st = Free
==>
var e: Entry;
begin
  e := buf[0];
  assert trk[e.trk].hold & trk[e.trk].claim & trk[e.trk].holdAg = e.ag & trk[e.trk].holdCls = e.cls
    "resend takes a tracker bound to another grant";
  granted[e.cls][e.ag][poolOf(e.trk)] := granted[e.cls][e.ag][poolOf(e.trk)] - 1;
  allocate(e.trk);
end;

ruleset p: Pool do
  rule "ingress takes a resend on a promise"
    CountedGrants & count > 0 & buf[0].kind = Resend & mayUse(p, buf[0].cls)
    & granted[buf[0].cls][buf[0].ag][p] > 0 & freeIn(p) > 0
  ==>
  var e: Entry;
  begin
    e := buf[0];
    cover "resend takes a reserved tracker" p != Shared;
    granted[e.cls][e.ag][p] := granted[e.cls][e.ag][p] - 1;
    promised[p] := promised[p] - 1;
    allocate(firstFreeIn(p));
  end;

  -- The old rule prefers a shared tracker. Counted promises leave the pool
  -- open, so either choice is checked.
  rule "ingress takes a request that is never retried"
    count > 0 & buf[0].kind = NoRetry & mayUse(p, buf[0].cls) & freeIn(p) > 0
    & (CountedGrants | p = Shared | freeIn(Shared) = 0)
    & (!CountedGrants | NoRetryOverPromise | availIn(p) > 0)
  ==>
  var t: Trk;
  begin
    t := firstFreeIn(p);
    if CountedGrants & availIn(p) <= 0 then
      cover "request that is never retried takes a promised tracker" true;
      trk[t].over := true;
    endif;
    allocate(t);
    cover "pool over-promised by two" CountedGrants & promised[p] >= readyIn(p) + 2; -- shared2
  end;
endruleset;

-- ------------------------------------------------------------------
-- Grants
-- ------------------------------------------------------------------

ruleset k: Class do
  rule "ingress grants a shared tracker"
    CountedGrants & waiting(k) & k = topWaiting() & availIn(Shared) > 0
  ==>
  begin
    cover "grant counts on a tracker still busy" freeIn(Shared) < availIn(Shared);
    cover "shared tracker granted to the higher class first" k > 0 & waiting(0); -- classes2
    promised[Shared] := promised[Shared] + 1;
    grant(k, Shared);
  end;

  rule "ingress grants a reserved tracker"
    CountedGrants & waiting(k) & availIn(k) > 0 & !(availIn(Shared) > 0)
  ==>
  begin
    promised[k] := promised[k] + 1;
    grant(k, k);
  end;
endruleset;

ruleset k: Class; t: Trk do
  rule "ingress binds a tracker to a grant"
    !CountedGrants & waiting(k) & candidate(t) & !noRetryTakes()
    & ((poolOf(t) = Shared & k = topWaiting()) | (t = k & !sharedCandidate()))
  ==>
  begin
    trk[t].hold := true;
    trk[t].holdAg := waitq[k].q[0];
    trk[t].holdCls := k;
    trk[t].claim := false;
    grant(k, poolOf(t));
  end;
endruleset;

-- ------------------------------------------------------------------
-- Properties
-- ------------------------------------------------------------------

invariant "every retried request waits or is granted"
  forall a: Agent do
    forall k: Class do
      retries[k][a] + grantsOf(a, k) = requestsIn(a, k, AckOnLink) + requestsIn(a, k, Retried)
                                       + requestsIn(a, k, Resent)
    endforall
  endforall;

invariant "every grant reaches its agent or is resent"
  forall a: Agent do
    forall k: Class do
      grantsOf(a, k) = ag[a].grantOnLink[k] + ag[a].grantHeld[k] + requestsIn(a, k, Resent)
    endforall
  endforall;

invariant "each waiting agent is queued once"
  forall k: Class do
    forall a: Agent do
      (retries[k][a] > 0 ? 1 : 0) = queuedIn(k, a)
    endforall
  endforall;

invariant "grants are counted on the pools they may use"
  forall a: Agent do
    forall k: Class do
      forall p: Pool do
        mayUse(p, k) | granted[k][a][p] = 0
      endforall
    endforall
  endforall;

invariant "promises match the grants outstanding"
  CountedGrants ->
    forall p: Pool do
      promised[p] = grantsOn(p)
    endforall;

invariant "promises never exceed the trackers ready plus those taken over a promise"
  CountedGrants ->
    forall p: Pool do
      promised[p] <= readyIn(p) + overIn(p)
    endforall;

invariant "promises never exceed the trackers of a pool"
  CountedGrants ->
    forall p: Pool do
      promised[p] <= poolSize(p)
    endforall;

invariant "a bound tracker is held for a waiting resend"
  !CountedGrants ->
    forall t: Trk do
      trk[t].hold -> trk[t].st != Busy & granted[trk[t].holdCls][trk[t].holdAg][poolOf(t)] > 0
    endforall;

liveness "every request can be served"
  forall a: Agent do
    forall s: Slot do
      ag[a].req[s].st = Idle
    endforall
  endforall;
