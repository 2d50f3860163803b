-- CONFIGURATION

const
  CAP: 2;              -- deepest channel
  CAP_IN: 1;           -- credits of each inbound channel
  CAP_DBI: 2;          -- back-invalidate credits, one per agent
  CAP_OUT: 1;          -- credits of DRSP and DDAT
  FIX_LINK: true;      -- credits wait for link-ready in both directions
  MAX_OUT: 2;          -- host requests, writebacks and NIC requests outstanding at once
  NIC_OPS: true;       -- NIC reads, writes and stashes
  MAINT_OP: 0;         -- maintenance operation run over both lines: 0 none, 1 CLEAN, 2 INVAL, 3 CLEAN_INV
  AT_MAX: false;       -- the partition of the lines can sit at its maximum
  PORT_HOLD: true;     -- a host request keeps its HREQ entry and credit until its GO, as the host port does
  WALK_LOCK: true;     -- a way the walker has work left on is locked against new client and host accesses
  HOST_CLAIM: true;    -- a host miss with no usable way claims the way against client accesses
  LATE_MAX: 2;         -- transactions started after a wait began that fail the wait checks
  HIT_WAIT: false;     -- also bound the wait of a host request that hits a line clients keep locked
  HIT_CLAIM: true;     -- a host request that hits a locked or pending line claims its way against client accesses
  TURN: true;          -- a grant that ends a hit claim hands the line to the NIC for a turn
  CHECK_LIVE: false;   -- also prove that a quiescent state stays reachable

type
  Agent: scalarset(2);
  Line: scalarset(2);
  Val: 0..1;           -- writes behind the newest, mod 2
  Cnt: 0..CAP;
  Late: 0..LATE_MAX;

  MType: enum {
    RdShared, RdOwn,                              -- HREQ
    DirtyEvict, CleanEvict,                       -- HWB
    RspI, RspS, RspIFwdM, RspSFwdM, GOAck,        -- HRSP
    SnpInv, SnpData,                              -- DBI
    GoS, GoE, WbCmp,                              -- DRSP
    Data                                          -- HDAT and DDAT
  };

  Msg: record
    mt: MType;
    ag: Agent;
    ln: Line;
    v: Val;
  end;

  Queue: record
    n: Cnt;
    m: array [0..CAP-1] of Msg;
  end;

  InChan: enum { HREQ, HWB, HRSP, HDAT };
  OutChan: enum { DBI, DRSP, DDAT };

  -- host agent cache line
  CState: enum { CI, CS, CE, CM };
  ReqKind: enum { RqNone, RqShared, RqOwn };
  GoKind: enum { GoNone, GotS, GotE };
  SnpKind: enum { SkNone, SkInv, SkData };

  AgentLine: record
    st: CState;
    v: Val;
    req: ReqKind;
    go: GoKind;
    dat: boolean;
    dv: Val;
    wb: boolean;
    snp: SnpKind;
  end;

  -- slice side
  WState: enum { WI, WP, WC, WD };

  Way: record
    tag: Line;
    st: WState;
    sh: array [Agent] of boolean;
    own: boolean;
    v: Val;
  end;

  Kind: enum { TNone, THost, TNicRd, TNicWr, TStash, TMaint };

  Trk: record
    kind: Kind;
    who: Agent;
    excl: boolean;
    fill: boolean;
    grant: boolean;
    inv: boolean;
    bi: array [Agent] of boolean;
  end;

  Vic: record
    valid: boolean;
    ln: Line;
    sh: array [Agent] of boolean;
    dirty: boolean;
    v: Val;
    bi: array [Agent] of boolean;
  end;

  HostPend: enum { PNone, PShared, POwn };
  NicOp: enum { NNone, NRd, NWr, NStash };
  MaintOp: enum { MNone, MClean, MInval, MCleanInv };

var
  -- link
  blk_up: boolean;
  lnk_up: boolean;
  granted: boolean;
  hcr: array [InChan] of Cnt;      -- credits held by the host side
  bcr: array [OutChan] of Cnt;     -- credits held by the block
  hreq: Queue;
  hwb: Queue;
  hrsp: Queue;
  hdat: Queue;
  dbi: Queue;
  drsp: Queue;
  ddat: Queue;

  -- host agents
  ag: array [Agent] of array [Line] of AgentLine;

  -- slice
  way: Way;
  tr: array [Line] of Trk;
  vic: Vic;
  hq: array [Agent] of array [Line] of HostPend;   -- host requests in their passes (retry queue)
  hhead: boolean;                                  -- the request at the head of HREQ is in its passes
  hdv: array [Agent] of array [Line] of boolean;   -- host data received
  hdd: array [Agent] of array [Line] of Val;
  nic: array [Line] of NicOp;
  mem: array [Line] of Val;
  at_max: boolean;                                 -- invalid ways are not eligible

  -- maintenance
  mop: MaintOp;
  mwalk: boolean;                                  -- the walker has still to pass the set
  mdue: array [Line] of boolean;                   -- no write, allocation or RdOwn since the start
  mrec: boolean;                                   -- a walker pass left work on the way, which is locked
  mlate: Late;                                     -- transactions started on the way since then
  claim: boolean;                                  -- the waiting host request claims the way
  hclaim: boolean;                                 -- the waiting host request hits and claims the way
  clate: Late;                                     -- client transactions started on the way since then
  hlate: Late;                                     -- client transactions started on the claimed line of a waiting host hit
  turn: boolean;                                   -- the line of the way is owed to the NIC

-- QUEUES

procedure Push(var q: Queue; t: MType; a: Agent; l: Line);
begin
  assert q.n < CAP "queue overflow";
  q.m[q.n].mt := t;
  q.m[q.n].ag := a;
  q.m[q.n].ln := l;
  undefine q.m[q.n].v;
  q.n := q.n + 1;
end;

procedure PushData(var q: Queue; a: Agent; l: Line; v: Val);
begin
  assert q.n < CAP "queue overflow";
  q.m[q.n].mt := Data;
  q.m[q.n].ag := a;
  q.m[q.n].ln := l;
  q.m[q.n].v := v;
  q.n := q.n + 1;
end;

procedure Pop(var q: Queue);
begin
  for i := 0 to CAP - 2 do
    q.m[i] := q.m[i + 1];
  endfor;
  undefine q.m[CAP - 1];
  q.n := q.n - 1;
end;

-- VERSIONS

procedure Age(var v: Val);
begin
  if !isundefined(v) then
    v := (v + 1) % 2;
  endif;
end;

procedure AgeQueue(var q: Queue; l: Line);
begin
  for i := 0 to CAP - 1 do
    if i < q.n then
      if q.m[i].ln = l then
        Age(q.m[i].v);
      endif;
    endif;
  endfor;
end;

-- A version counts the writes since the copy was taken, so a write ages every
-- copy of its line and leaves the writer at 0. States that differ only in how
-- many writes a line has seen are then one state.
procedure Write(l: Line);
begin
  mdue[l] := false;
  Age(mem[l]);
  for a: Agent do
    Age(ag[a][l].v);
    Age(ag[a][l].dv);
    Age(hdd[a][l]);
  endfor;
  if way.st != WI then
    if way.tag = l then
      Age(way.v);
    endif;
  endif;
  if vic.valid then
    if vic.ln = l then
      Age(vic.v);
    endif;
  endif;
  AgeQueue(hreq, l);
  AgeQueue(hwb, l);
  AgeQueue(hrsp, l);
  AgeQueue(hdat, l);
  AgeQueue(dbi, l);
  AgeQueue(drsp, l);
  AgeQueue(ddat, l);
end;

-- send on an outbound channel with a block credit
procedure SendOut(var q: Queue; c: OutChan; t: MType; a: Agent; l: Line);
begin
  assert bcr[c] > 0 "outbound send without credit";
  bcr[c] := bcr[c] - 1;
  Push(q, t, a, l);
end;

procedure SendIn(var q: Queue; c: InChan; t: MType; a: Agent; l: Line);
begin
  assert hcr[c] > 0 "inbound send without credit";
  hcr[c] := hcr[c] - 1;
  Push(q, t, a, l);
end;

-- SLICE HELPERS

function Resident(l: Line): boolean;
begin
  return way.st != WI & way.tag = l;
end;

function HeldVic(l: Line): boolean;
begin
  return vic.valid & vic.ln = l;
end;

function Locked(l: Line): boolean;
begin
  return tr[l].kind != TNone | HeldVic(l);
end;

function Sharers(): 0..2;
var n: 0..2;
begin
  n := 0;
  for a: Agent do
    if way.sh[a] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- the walker has work left on the way of l
function WalkLocked(l: Line): boolean;
begin
  return WALK_LOCK & mrec & way.st != WI & way.tag = l;
end;

-- the way is claimed by the waiting host request
function Claimed(): boolean;
begin
  return (HOST_CLAIM & claim) | (HIT_CLAIM & hclaim);
end;

-- the way is usable by a host miss, which takes an invalid way at its
-- maximum too because the set then holds no line of its partition
function HostWayOk(): boolean;
begin
  if way.st = WI then
    return true;
  endif;
  if way.st = WP then
    return false;
  endif;
  return !Locked(way.tag);
end;

-- the way is eligible as a victim of a NIC miss (or empty)
function WayEligible(): boolean;
begin
  if Claimed() then
    return false;
  endif;
  if way.st = WI then
    return !at_max;
  endif;
  return HostWayOk();
end;

-- A transaction takes the way while the walker or a host request waits for
-- it. Each one can be followed by another, so a count that reaches LATE_MAX
-- stands for a wait without end.
procedure LateStart(client: boolean);
begin
  if way.st != WI then
    if mrec & mlate < LATE_MAX then
      mlate := mlate + 1;
    endif;
    if client & claim & clate < LATE_MAX &
       (exists a: Agent do exists l: Line do hq[a][l] != PNone & !Resident(l) end end) then
      clate := clate + 1;
    endif;
    if client & HIT_WAIT & hclaim & hlate < LATE_MAX & (exists a: Agent do hq[a][way.tag] != PNone end) then
      hlate := hlate + 1;
    endif;
  endif;
end;

-- eviction buffers and back-invalidate credits are available
function AllocReady(): boolean;
begin
  if way.st = WI then
    return true;
  endif;
  if Sharers() = 0 then
    return true;
  endif;
  return !vic.valid & bcr[DBI] >= Sharers();
end;

procedure ClearTrk(l: Line);
begin
  undefine tr[l];
  tr[l].kind := TNone;
  tr[l].fill := false;
  tr[l].grant := false;
  for a: Agent do
    tr[l].bi[a] := false;
  endfor;
end;

procedure ClearVic();
begin
  undefine vic;
  vic.valid := false;
  vic.dirty := false;
  for a: Agent do
    vic.sh[a] := false;
    vic.bi[a] := false;
  endfor;
end;

procedure ClearWay();
begin
  undefine way;
  turn := false;
  way.st := WI;
  way.own := false;
  for a: Agent do
    way.sh[a] := false;
  endfor;
end;

-- evict the way if needed and reserve it for l in P
procedure Allocate(l: Line);
var m: Line;
begin
  if way.st != WI then
    m := way.tag;
    if Sharers() > 0 then
      vic.valid := true;
      vic.ln := m;
      vic.dirty := (way.st = WD);
      if vic.dirty then
        vic.v := way.v;
      endif;
      for a: Agent do
        vic.sh[a] := way.sh[a];
        if way.sh[a] then
          vic.bi[a] := true;
          SendOut(dbi, DBI, SnpInv, a, m);
        endif;
      endfor;
    elsif way.st = WD then
      mem[m] := way.v;
    endif;
  endif;
  ClearWay();
  way.tag := l;
  way.st := WP;
  mdue[l] := false;
  -- a way pending for a new line is outside the walker's record, which then holds no work
  if mrec then
    mwalk := false;
    mrec := false;
    mlate := 0;
  endif;
end;

-- memory of a line that is dirty in the way or the victim record is not read
procedure SetDirty(l: Line);
begin
  way.st := WD;
  undefine mem[l];
end;

function Targets(a: Agent; excl: boolean): 0..2;
var n: 0..2;
begin
  n := 0;
  for b: Agent do
    if b != a & way.sh[b] & (excl | way.own) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- no host copy can exist while the slice itself writes
procedure CheckNoHostCopy(l: Line);
begin
  for a: Agent do
    assert ag[a][l].st = CI "NIC write while a host agent holds the line";
  endfor;
end;

procedure CheckNoHostOwner(l: Line);
begin
  for a: Agent do
    assert ag[a][l].st != CE & ag[a][l].st != CM "NIC read while a host agent owns the line";
  endfor;
end;

function Outstanding(): 0..5;
var n: 0..5;
begin
  n := 0;
  for a: Agent do
    for l: Line do
      if ag[a][l].req != RqNone | ag[a][l].wb then
        n := n + 1;
      endif;
    endfor;
  endfor;
  if exists l: Line do nic[l] != NNone end then
    n := n + 1;
  endif;
  return n;
end;

-- STARTUP

startstate "reset"
begin
  blk_up := false;
  lnk_up := false;
  granted := false;
  for c: InChan do
    hcr[c] := 0;
  endfor;
  for c: OutChan do
    bcr[c] := 0;
  endfor;
  undefine hreq;
  hreq.n := 0;
  undefine hwb;
  hwb.n := 0;
  undefine hrsp;
  hrsp.n := 0;
  undefine hdat;
  hdat.n := 0;
  undefine dbi;
  dbi.n := 0;
  undefine drsp;
  drsp.n := 0;
  undefine ddat;
  ddat.n := 0;
  for a: Agent do
    for l: Line do
      undefine ag[a][l];
      ag[a][l].st := CI;
      ag[a][l].req := RqNone;
      ag[a][l].go := GoNone;
      ag[a][l].dat := false;
      ag[a][l].wb := false;
      ag[a][l].snp := SkNone;
      hq[a][l] := PNone;
      hdv[a][l] := false;
      undefine hdd[a][l];
    endfor;
  endfor;
  hhead := false;
  ClearWay();
  ClearVic();
  for l: Line do
    ClearTrk(l);
    nic[l] := NNone;
    mem[l] := 0;
    mdue[l] := false;
  endfor;
  at_max := false;
  mop := MNone;
  mwalk := false;
  mrec := false;
  mlate := 0;
  claim := false;
  hclaim := false;
  clate := 0;
  hlate := 0;
  turn := false;
end;

-- LINK BRING-UP

-- Without the fix each side returns its credits when it leaves reset, and
-- they are lost when the other side is still in reset.
rule "block leaves reset"
  !blk_up
==>
begin
  blk_up := true;
  if !FIX_LINK & lnk_up then
    for c: InChan do
      hcr[c] := CAP_IN;
    endfor;
  endif;
end;

rule "link leaves reset"
  !lnk_up
==>
begin
  lnk_up := true;
  if !FIX_LINK & blk_up then
    bcr[DBI] := CAP_DBI;
    bcr[DRSP] := CAP_OUT;
    bcr[DDAT] := CAP_OUT;
  endif;
end;

rule "link ready both ways"
  FIX_LINK & blk_up & lnk_up & !granted
==>
begin
  granted := true;
  for c: InChan do
    hcr[c] := CAP_IN;
  endfor;
  bcr[DBI] := CAP_DBI;
  bcr[DRSP] := CAP_OUT;
  bcr[DDAT] := CAP_OUT;
end;

-- HOST AGENTS

function CanAnswer(a: Agent; l: Line): boolean;
begin
  return hcr[HRSP] > 0 & (ag[a][l].st != CM | hcr[HDAT] > 0);
end;

-- An agent drops an S or E copy silently only where the slice can see it:
-- when it answers a BISnpData or sends a request. Until then an agent that has
-- dropped acts exactly as one that has not.
procedure Drop(a: Agent; l: Line);
begin
  ag[a][l].st := CI;
  undefine ag[a][l].v;
end;

function CanDrop(a: Agent; l: Line): boolean;
begin
  return (ag[a][l].st = CS | ag[a][l].st = CE) & ag[a][l].snp = SkData;
end;

-- M answers with data, BISnpData leaves S, BISnpInv leaves I
procedure Answer(a: Agent; l: Line; drop: boolean);
begin
  if drop then
    Drop(a, l);
  endif;
  if ag[a][l].st = CM then
    if ag[a][l].snp = SkInv then
      SendIn(hrsp, HRSP, RspIFwdM, a, l);
    else
      SendIn(hrsp, HRSP, RspSFwdM, a, l);
    endif;
    hcr[HDAT] := hcr[HDAT] - 1;
    PushData(hdat, a, l, ag[a][l].v);
  elsif ag[a][l].snp = SkData & ag[a][l].st != CI then
    SendIn(hrsp, HRSP, RspS, a, l);
  else
    SendIn(hrsp, HRSP, RspI, a, l);
  endif;
  if ag[a][l].snp = SkInv | ag[a][l].st = CI then
    ag[a][l].st := CI;
    undefine ag[a][l].v;
  else
    ag[a][l].st := CS;
  endif;
  ag[a][l].snp := SkNone;
end;

ruleset a: Agent; l: Line do

  rule "agent RdShared"
    ag[a][l].st != CM & ag[a][l].req = RqNone & !ag[a][l].wb & hcr[HREQ] > 0 & Outstanding() < MAX_OUT
  ==>
  begin
    if ag[a][l].st != CI then
      Drop(a, l);
    endif;
    ag[a][l].req := RqShared;
    SendIn(hreq, HREQ, RdShared, a, l);
  end;

  rule "agent RdOwn"
    ag[a][l].st != CM & ag[a][l].req = RqNone & !ag[a][l].wb & hcr[HREQ] > 0 & Outstanding() < MAX_OUT
  ==>
  begin
    if ag[a][l].st = CE then
      Drop(a, l);
    endif;
    ag[a][l].req := RqOwn;
    SendIn(hreq, HREQ, RdOwn, a, l);
  end;

  rule "agent DirtyEvict"
    ag[a][l].st = CM & ag[a][l].req = RqNone & !ag[a][l].wb & hcr[HWB] > 0 & hcr[HDAT] > 0 & Outstanding() < MAX_OUT
  ==>
  begin
    ag[a][l].wb := true;
    SendIn(hwb, HWB, DirtyEvict, a, l);
    hcr[HDAT] := hcr[HDAT] - 1;
    PushData(hdat, a, l, ag[a][l].v);
    ag[a][l].st := CI;
    undefine ag[a][l].v;
  end;

  rule "agent CleanEvict"
    (ag[a][l].st = CS | ag[a][l].st = CE) & ag[a][l].req = RqNone & !ag[a][l].wb & hcr[HWB] > 0 & Outstanding() < MAX_OUT
  ==>
  begin
    ag[a][l].wb := true;
    SendIn(hwb, HWB, CleanEvict, a, l);
    ag[a][l].st := CI;
    undefine ag[a][l].v;
  end;

  -- one store per ownership keeps the version counter small
  rule "agent store"
    ag[a][l].st = CE
  ==>
  begin
    ag[a][l].st := CM;
    Write(l);
    ag[a][l].v := 0;
  end;

  rule "agent installs grant"
    ag[a][l].go != GoNone & ag[a][l].dat & hcr[HRSP] > 0
  ==>
  begin
    if ag[a][l].go = GotE then
      ag[a][l].st := CE;
    else
      ag[a][l].st := CS;
    endif;
    ag[a][l].v := ag[a][l].dv;
    ag[a][l].req := RqNone;
    ag[a][l].go := GoNone;
    ag[a][l].dat := false;
    undefine ag[a][l].dv;
    SendIn(hrsp, HRSP, GOAck, a, l);
  end;

endruleset;

ruleset a: Agent; l: Line; drop: boolean do

  -- A held back-invalidate waits for WbCmp, never for the agent's own read.
  rule "agent answers held back-invalidate"
    ag[a][l].snp != SkNone & !ag[a][l].wb & CanAnswer(a, l) & (!drop | CanDrop(a, l))
  ==>
  begin
    Answer(a, l, drop);
  end;

endruleset;

-- agents always accept DBI, DRSP and DDAT
ruleset drop: boolean do

rule "agent takes DBI"
  dbi.n > 0 &
  (!drop | (dbi.m[0].mt = SnpData & !ag[dbi.m[0].ag][dbi.m[0].ln].wb &
            (ag[dbi.m[0].ag][dbi.m[0].ln].st = CS | ag[dbi.m[0].ag][dbi.m[0].ln].st = CE) & hcr[HRSP] > 0))
==>
var a: Agent; l: Line;
begin
  a := dbi.m[0].ag;
  l := dbi.m[0].ln;
  if ag[a][l].snp != SkNone then
    error "second back-invalidate for one line";
  endif;
  if dbi.m[0].mt = SnpInv then
    ag[a][l].snp := SkInv;
  else
    ag[a][l].snp := SkData;
  endif;
  Pop(dbi);
  bcr[DBI] := bcr[DBI] + 1;
  if !ag[a][l].wb & CanAnswer(a, l) then
    Answer(a, l, drop);
  endif;
end;

endruleset;

rule "agent takes DRSP"
  drsp.n > 0
==>
var a: Agent; l: Line;
begin
  a := drsp.m[0].ag;
  l := drsp.m[0].ln;
  switch drsp.m[0].mt
  case GoS:
    if ag[a][l].req != RqShared | ag[a][l].go != GoNone then
      error "unexpected GO_S";
    endif;
    ag[a][l].go := GotS;
  case GoE:
    if ag[a][l].req != RqOwn | ag[a][l].go != GoNone then
      error "unexpected GO_E";
    endif;
    ag[a][l].go := GotE;
  case WbCmp:
    if !ag[a][l].wb then
      error "unexpected WbCmp";
    endif;
    ag[a][l].wb := false;
  else
    error "bad DRSP message";
  endswitch;
  Pop(drsp);
  bcr[DRSP] := bcr[DRSP] + 1;
end;

rule "agent takes DDAT"
  ddat.n > 0
==>
var a: Agent; l: Line;
begin
  a := ddat.m[0].ag;
  l := ddat.m[0].ln;
  if ag[a][l].req = RqNone | ag[a][l].dat then
    error "unexpected DDAT";
  endif;
  ag[a][l].dat := true;
  ag[a][l].dv := ddat.m[0].v;
  Pop(ddat);
  bcr[DDAT] := bcr[DDAT] + 1;
end;

-- SLICE: NEW REQUESTS

-- A host request retries while its line is locked or the set has no
-- usable way, because inclusion needs the allocation.
function CanStart(a: Agent; l: Line): boolean;
begin
  return hq[a][l] != PNone & !Locked(l) & !(turn & Resident(l)) &
         (Resident(l) ? !WalkLocked(l) & bcr[DBI] >= Targets(a, hq[a][l] = POwn)
                      : HostWayOk() & AllocReady());
end;

-- A miss that finds no usable way claims it until the request allocates.
function ClaimWanted(l: Line): boolean;
begin
  return !Resident(l) & !HostWayOk() & !turn;
end;

-- A request whose line is resident or pending claims the way until its grant.
-- Only NIC accesses read the claim, so without them it is left clear.
function HitClaimWanted(l: Line): boolean;
begin
  return NIC_OPS & Resident(l) & !turn;
end;

procedure Start(a: Agent; l: Line);
var excl: boolean;
begin
  excl := (hq[a][l] = POwn);
  hq[a][l] := PNone;
  -- The model has no NIC access that waits, so every grant that ends a hit
  -- claim is taken to have held one back.
  if TURN & hclaim & Resident(l) then
    turn := true;
  endif;
  claim := false;
  hclaim := false;
  clate := 0;
  hlate := 0;
  -- a line that an agent takes for ownership during an operation may stay owned
  if excl then
    mdue[l] := false;
  endif;
  ClearTrk(l);
  tr[l].kind := THost;
  tr[l].who := a;
  tr[l].excl := excl;
  tr[l].inv := excl;
  if Resident(l) then
    LateStart(false);
    for b: Agent do
      if b != a & way.sh[b] & (excl | way.own) then
        tr[l].bi[b] := true;
        if excl then
          SendOut(dbi, DBI, SnpInv, b, l);
        else
          SendOut(dbi, DBI, SnpData, b, l);
        endif;
      endif;
    endfor;
    -- the owner flag of a requester that dropped its E copy is stale
    if !excl & way.own & way.sh[a] then
      way.own := false;
    endif;
  else
    Allocate(l);
    tr[l].fill := true;
  endif;
end;

-- A request that can start does so in its first pass. With PORT_HOLD the
-- request stays at the head of HREQ with its credit until its GO, as in the
-- host port, so the requests behind it wait for it.
rule "slice takes HREQ"
  hreq.n > 0 & !hhead
==>
var a: Agent; l: Line;
begin
  a := hreq.m[0].ag;
  l := hreq.m[0].ln;
  if hq[a][l] != PNone then
    error "second host request for one line";
  endif;
  if hreq.m[0].mt = RdShared then
    hq[a][l] := PShared;
  else
    hq[a][l] := POwn;
  endif;
  if PORT_HOLD then
    hhead := true;
  else
    Pop(hreq);
    hcr[HREQ] := hcr[HREQ] + 1;
  endif;
  if CanStart(a, l) then
    Start(a, l);
  else
    claim := ClaimWanted(l);
    hclaim := HitClaimWanted(l);
  endif;
end;

ruleset a: Agent; l: Line do

  rule "slice replays host request"
    CanStart(a, l)
  ==>
  begin
    Start(a, l);
  end;

  -- A pass that cannot start sets the claim again or drops it. Passes that
  -- change nothing are left out.
  rule "slice retries host request"
    hq[a][l] != PNone & !CanStart(a, l) & (claim != ClaimWanted(l) | hclaim != HitClaimWanted(l))
  ==>
  begin
    claim := ClaimWanted(l);
    hclaim := HitClaimWanted(l);
    if !claim then
      clate := 0;
    endif;
  end;

endruleset;

-- The turn's count runs out once the line is neither locked nor held by
-- the walker. The count itself is left out, so it may end in any such step.
rule "turn of the NIC ends"
  turn & !Locked(way.tag) & !WalkLocked(way.tag)
==>
begin
  turn := false;
end;

ruleset l: Line; op: NicOp do

  -- One NIC request at a time, modelled from the pass that accepts it. A
  -- write or stash that hits takes a tracker entry, which keeps the way
  -- until the data is merged.
  rule "NIC request"
    NIC_OPS & blk_up & op != NNone & (forall m: Line do nic[m] = NNone end) & Outstanding() < MAX_OUT &
    tr[l].kind = TNone & !HeldVic(l) &
    (Resident(l) ? (!WalkLocked(l) & !Claimed() &
                    (op = NRd ? (!way.own | bcr[DBI] > 0) : bcr[DBI] >= Sharers()))
                 : (!WayEligible() | AllocReady()))
  ==>
  begin
    nic[l] := op;
    if Resident(l) then
      turn := false;
      if nic[l] = NRd then
        if way.own then
          LateStart(true);
          ClearTrk(l);
          tr[l].kind := TNicRd;
          tr[l].inv := false;
          for b: Agent do
            if way.sh[b] then
              tr[l].bi[b] := true;
              SendOut(dbi, DBI, SnpData, b, l);
            endif;
          endfor;
        else
          CheckNoHostOwner(l);
          assert way.v = 0 "NIC read hit returns stale data";
          nic[l] := NNone;
        endif;
      else
        LateStart(true);
        ClearTrk(l);
        if nic[l] = NWr then
          tr[l].kind := TNicWr;
        else
          tr[l].kind := TStash;
        endif;
        tr[l].inv := true;
        for b: Agent do
          if way.sh[b] then
            tr[l].bi[b] := true;
            SendOut(dbi, DBI, SnpInv, b, l);
          endif;
        endfor;
      endif;
    elsif WayEligible() then
      LateStart(true);
      Allocate(l);
      if nic[l] = NStash then
        -- full line, no fill
        CheckNoHostCopy(l);
        Write(l);
        way.v := 0;
        SetDirty(l);
        nic[l] := NNone;
      else
        ClearTrk(l);
        if nic[l] = NRd then
          tr[l].kind := TNicRd;
        else
          tr[l].kind := TNicWr;
        endif;
        tr[l].inv := false;
        tr[l].fill := true;
      endif;
    else
      -- no eligible way, served without allocation
      if nic[l] = NRd then
        CheckNoHostOwner(l);
        assert mem[l] = 0 "uncached NIC read returns stale data";
      else
        CheckNoHostCopy(l);
        if nic[l] = NWr then
          assert mem[l] = 0 "write-through merges into stale data";
        endif;
        Write(l);
        mem[l] := 0;
      endif;
      nic[l] := NNone;
    endif;
  end;

endruleset;

ruleset l: Line do

  rule "memory returns fill"
    tr[l].kind != TNone & tr[l].fill
  ==>
  begin
    assert way.st = WP & way.tag = l "fill without a pending way";
    assert mem[l] = 0 "fill reads stale memory";
    way.v := mem[l];
    way.st := WC;
    tr[l].fill := false;
  end;

  -- snoops done and fill in, finish the transaction
  rule "slice completes transaction"
    tr[l].kind != TNone & !tr[l].fill & !tr[l].grant &
    (forall b: Agent do !tr[l].bi[b] end) &
    (tr[l].kind != THost | (bcr[DRSP] > 0 & bcr[DDAT] > 0))
  ==>
  var a: Agent;
  begin
    switch tr[l].kind
    case THost:
      a := tr[l].who;
      if tr[l].excl then
        for b: Agent do
          assert b = a | !way.sh[b] "GO_E with other sharers";
        endfor;
        way.own := true;
        SendOut(drsp, DRSP, GoE, a, l);
      else
        assert !way.own | way.sh[a] "GO_S while another agent owns";
        way.own := false;
        SendOut(drsp, DRSP, GoS, a, l);
      endif;
      way.sh[a] := true;
      bcr[DDAT] := bcr[DDAT] - 1;
      PushData(ddat, a, l, way.v);
      tr[l].grant := true;
      undefine tr[l].excl;
      undefine tr[l].inv;
      if PORT_HOLD then
        assert hhead & hreq.n > 0 & hreq.m[0].ag = a & hreq.m[0].ln = l "GO for a request not at the HREQ head";
        Pop(hreq);
        hcr[HREQ] := hcr[HREQ] + 1;
        hhead := false;
      endif;
    case TNicRd:
      CheckNoHostOwner(l);
      assert way.v = 0 "NIC read returns stale data";
      ClearTrk(l);
      nic[l] := NNone;
    case TNicWr:
      CheckNoHostCopy(l);
      assert way.v = 0 "NIC write merges into stale data";
      Write(l);
      way.v := 0;
      SetDirty(l);
      ClearTrk(l);
      nic[l] := NNone;
    case TStash:
      CheckNoHostCopy(l);
      Write(l);
      way.v := 0;
      SetDirty(l);
      ClearTrk(l);
      nic[l] := NNone;
    case TMaint:
      ClearTrk(l);
    endswitch;
  end;

endruleset;

rule "victim released"
  vic.valid & (forall b: Agent do !vic.bi[b] end)
==>
begin
  for b: Agent do
    assert ag[b][vic.ln].st = CI "victim released while a host copy exists";
  endfor;
  if vic.dirty then
    mem[vic.ln] := vic.v;
  endif;
  ClearVic();
end;

-- SLICE: PARTITION AT ITS MAXIMUM

-- The flag stands for the occupancy of the other slices, so it can change in
-- any step.
rule "partition reaches its maximum"
  AT_MAX & !at_max
==>
begin
  at_max := true;
end;

rule "partition leaves its maximum"
  at_max
==>
begin
  at_max := false;
end;

-- SLICE: MAINTENANCE

-- The scope holds both lines, so a range and a partition operation look alike.
rule "maintenance starts"
  MAINT_OP != 0 & blk_up & mop = MNone
==>
begin
  switch MAINT_OP
  case 1:
    mop := MClean;
  case 2:
    mop := MInval;
  else
    mop := MCleanInv;
  endswitch;
  mwalk := true;
  for l: Line do
    mdue[l] := true;
  endfor;
end;

-- Both lines share the one way of the set, so a walker pass handles the way
-- that is resident. A held victim has left the set, so the pass does not see
-- it and the drain covers it. Owned or host-held lines are snooped in place
-- and the walker comes back to the set for them.
function WalkerCanAct(): boolean;
begin
  return way.st = WI | (way.st != WP & tr[way.tag].kind = TNone & bcr[DBI] >= Sharers());
end;

-- A pass that finds the way pending, held by a transaction or short of
-- back-invalidate credits leaves work there. From that pass until the walker
-- has finished with the way, the way is locked (WALK_LOCK).
rule "walker pass leaves the way busy"
  mwalk & !mrec & !WalkerCanAct()
==>
begin
  mrec := true;
end;

ruleset keep: boolean do

  rule "walker pass"
    mwalk & WalkerCanAct() & (keep | mop = MInval)
  ==>
  var l: Line;
  begin
    if way.st = WI then
      mwalk := false;
    else
      l := way.tag;
      if mop = MClean & way.own then
        ClearTrk(l);
        tr[l].kind := TMaint;
        tr[l].inv := false;
        for b: Agent do
          if way.sh[b] then
            tr[l].bi[b] := true;
            SendOut(dbi, DBI, SnpData, b, l);
          endif;
        endfor;
        mrec := true;
      elsif mop != MClean & Sharers() > 0 then
        ClearTrk(l);
        tr[l].kind := TMaint;
        tr[l].inv := true;
        for b: Agent do
          if way.sh[b] then
            tr[l].bi[b] := true;
            SendOut(dbi, DBI, SnpInv, b, l);
          endif;
        endfor;
        mrec := true;
      else
        if way.st = WD then
          if keep then
            mem[l] := way.v;
          else
            -- INVAL may drop dirty data, after which memory holds the newest copy
            mem[l] := 0;
          endif;
        endif;
        if mop = MClean then
          way.st := WC;
        else
          ClearWay();
        endif;
        mwalk := false;
        mrec := false;
        mlate := 0;
      endif;
    endif;
  end;

endruleset;

-- The slice reports done once the walk has ended and the tracker entries and
-- held victim have drained. Lines written or allocated since the start may be
-- left as they are.
rule "maintenance done"
  mop != MNone & !mwalk & !vic.valid & (forall l: Line do tr[l].kind = TNone end)
==>
begin
  for l: Line do
    if mdue[l] then
      if mop != MInval then
        assert !(Resident(l) & way.st = WD) & mem[l] = 0 "memory misses a write ordered before the maintenance start";
      endif;
      for a: Agent do
        if mop = MClean then
          assert ag[a][l].st != CE & ag[a][l].st != CM "an agent owns a cleaned line";
        else
          assert ag[a][l].st = CI & ag[a][l].go = GoNone "an agent holds an invalidated line";
        endif;
      endfor;
      if mop != MClean then
        assert !Resident(l) "an invalidated line is resident";
      endif;
    endif;
    mdue[l] := false;
  endfor;
  mop := MNone;
end;

-- SLICE: HOST DATA, RESPONSES AND WRITEBACKS

rule "slice takes HDAT"
  hdat.n > 0
==>
var a: Agent; l: Line;
begin
  a := hdat.m[0].ag;
  l := hdat.m[0].ln;
  if hdv[a][l] then
    error "second host data for one line";
  endif;
  hdv[a][l] := true;
  hdd[a][l] := hdat.m[0].v;
  Pop(hdat);
  hcr[HDAT] := hcr[HDAT] + 1;
end;

-- responses with data wait for their HDAT beats
rule "slice takes HRSP"
  hrsp.n > 0 &
  ((hrsp.m[0].mt != RspIFwdM & hrsp.m[0].mt != RspSFwdM) | hdv[hrsp.m[0].ag][hrsp.m[0].ln])
==>
var a: Agent; l: Line; t: MType;
begin
  a := hrsp.m[0].ag;
  l := hrsp.m[0].ln;
  t := hrsp.m[0].mt;
  if t = GOAck then
    if tr[l].kind != THost | !tr[l].grant | tr[l].who != a then
      error "unexpected GOAck";
    endif;
    ClearTrk(l);
  elsif HeldVic(l) & vic.bi[a] then
    if t = RspS | t = RspSFwdM then
      error "RspS to an invalidate";
    endif;
    vic.bi[a] := false;
    vic.sh[a] := false;
    if t = RspIFwdM then
      vic.dirty := true;
      undefine mem[l];
      vic.v := hdd[a][l];
      hdv[a][l] := false;
      undefine hdd[a][l];
    endif;
  elsif tr[l].kind != TNone & tr[l].bi[a] then
    if tr[l].inv & (t = RspS | t = RspSFwdM) then
      error "RspS to an invalidate";
    endif;
    tr[l].bi[a] := false;
    way.own := false;
    if t = RspI | t = RspIFwdM then
      way.sh[a] := false;
    endif;
    if t = RspIFwdM | t = RspSFwdM then
      way.v := hdd[a][l];
      SetDirty(l);
      hdv[a][l] := false;
      undefine hdd[a][l];
    endif;
  else
    error "unexpected snoop response";
  endif;
  Pop(hrsp);
  hcr[HRSP] := hcr[HRSP] + 1;
end;

-- Host writebacks never retry. A locked line's holder absorbs them.
rule "slice takes HWB"
  hwb.n > 0 & bcr[DRSP] > 0 &
  (hwb.m[0].mt != DirtyEvict | hdv[hwb.m[0].ag][hwb.m[0].ln])
==>
var a: Agent; l: Line; dirty: boolean;
begin
  a := hwb.m[0].ag;
  l := hwb.m[0].ln;
  dirty := (hwb.m[0].mt = DirtyEvict);
  if HeldVic(l) then
    vic.sh[a] := false;
    if dirty then
      vic.dirty := true;
      undefine mem[l];
      vic.v := hdd[a][l];
    endif;
  elsif Resident(l) & way.st != WP then
    if way.sh[a] then
      way.own := false;
    endif;
    way.sh[a] := false;
    if dirty then
      way.v := hdd[a][l];
      SetDirty(l);
    endif;
  else
    error "host writeback of a line neither resident nor held";
  endif;
  if dirty then
    hdv[a][l] := false;
    undefine hdd[a][l];
  endif;
  SendOut(drsp, DRSP, WbCmp, a, l);
  Pop(hwb);
  hcr[HWB] := hcr[HWB] + 1;
end;

-- PROPERTIES

invariant "single writer or many readers"
  forall l: Line do
    forall a: Agent do
      (ag[a][l].st = CE | ag[a][l].st = CM) ->
        forall b: Agent do b = a | ag[b][l].st = CI end
    end
  end;

invariant "host copies hold the last write"
  forall l: Line do
    forall a: Agent do
      ag[a][l].st != CI -> ag[a][l].v = 0
    end
  end;

invariant "inclusion"
  forall l: Line do
    forall a: Agent do
      (ag[a][l].st != CI | ag[a][l].go != GoNone) ->
        ((Resident(l) & way.st != WP & way.sh[a]) | (HeldVic(l) & vic.sh[a]))
    end
  end;

invariant "owner recorded"
  forall l: Line do
    forall a: Agent do
      (ag[a][l].st = CE | ag[a][l].st = CM) ->
        ((Resident(l) & way.own & way.sh[a]) | (HeldVic(l) & vic.sh[a]))
    end
  end;

invariant "memory holds the last write of an uncached line"
  forall l: Line do
    (!Resident(l) & !HeldVic(l)) -> mem[l] = 0
  end;

-- only the transactions in flight when the wait began hold the way
invariant "walker waits for a bounded number of transactions"
  mlate < LATE_MAX;

invariant "host request waits for a bounded number of client transactions"
  clate < LATE_MAX;

invariant "host request that hits waits for a bounded number of client transactions"
  hlate < LATE_MAX;

liveness "quiescent state reachable"
  !CHECK_LIVE |
  (hreq.n = 0 & hwb.n = 0 & hrsp.n = 0 & hdat.n = 0 & dbi.n = 0 & drsp.n = 0 & ddat.n = 0 &
   !vic.valid &
   mop = MNone &
   (forall l: Line do tr[l].kind = TNone & nic[l] = NNone end) &
   (forall a: Agent do forall l: Line do
      hq[a][l] = PNone & ag[a][l].req = RqNone & !ag[a][l].wb & ag[a][l].snp = SkNone
    end end) &
   (forall c: InChan do hcr[c] = CAP_IN end) &
   bcr[DBI] = CAP_DBI & bcr[DRSP] = CAP_OUT & bcr[DDAT] = CAP_OUT);

liveness "host agent can own a line"
  !CHECK_LIVE |
  exists a: Agent do exists l: Line do ag[a][l].st = CM end end;
