-- CONFIGURATION

const
  NA: 2;                -- host agents
  RQ: 2;                -- retry queue entries
  FIX_VICTIM: true;     -- victim choice skips ways used by older passes
  FIX_MERGE: true;      -- victim choice skips ways with a merge in flight
  FIX_WB: true;         -- a writeback behind an older pass waits for its allocation
  SET_GAP: true;        -- S0 admits no pass to the set of the pass in S1
  MAX_OUT: 2;           -- host requests, writebacks and the NIC request outstanding at once
  AT_MAX: false;        -- the partition of the lines can sit at its maximum
  NIC_STASH: true;      -- the NIC client stashes as well as reading and writing
  CLEAN_EVICT: false;   -- agents also send CleanEvict, besides dropping S and E lines silently
  CHECK_LIVE: false;    -- also prove that a quiescent state stays reachable

type
  Agent: scalarset(NA);
  Line: scalarset(2);
  Val: 0..1;            -- writes behind the newest, mod 2
  Slot: 0..RQ-1;
  Count: 0..RQ;

  -- host agent
  CState: enum { CI, CS, CE, CM };
  ReqKind: enum { RqNone, RqShared, RqOwn };
  SnpKind: enum { SkNone, SkInv, SkData };
  Act: enum { AsHeld, Dropped, Stored };  -- what the agent did before it answers

  AgentLine: record
    st: CState;
    v: Val;
    req: ReqKind;
    wb: boolean;
    snp: SnpKind;
  end;

  -- channels, one slot per agent and line
  RspKind: enum { RNone, RI, RS, RIF, RSF, RAck };
  GoKind: enum { DNone, DGoS, DGoE, DWbCmp };

  -- slice
  WState: enum { WI, WP, WC, WD };

  Row: record
    tag: Line;
    st: WState;
    sh: array [Agent] of boolean;
    own: boolean;
  end;

  Kind: enum { TNone, THost, TNicRd, TNicWr, TStash, TVic };
  FillState: enum { FNone, FWait, FInPipe };

  Trk: record
    kind: Kind;
    who: Agent;
    excl: boolean;
    fill: FillState;
    fv: Val;
    grant: boolean;
    inv: boolean;
    bi: array [Agent] of boolean;
    vsh: array [Agent] of boolean;
    vdirty: boolean;
    vv: Val;
  end;

  LineSet: array [Line] of boolean;

  Merge: record
    valid: boolean;
    base: Val;
  end;

  PKind: enum { PNone, PCRd, PCWr, PCSt, PRdS, PRdO, PWbD, PWbC, PRsp, PAck, PFill };

  Pass: record
    k: PKind;
    ln: Line;
    ag: Agent;
    rt: RspKind;
    v: Val;
    slot: Slot;
    stall: boolean;     -- line hit in the CAMs, an older pass or an older waiting entry
    keep: boolean;      -- the way is excluded from victim choice
  end;

  QEntry: record
    valid: boolean;
    k: PKind;
    ln: Line;
    ag: Agent;
    inflight: boolean;
  end;

var
  -- host agents and channels
  ag: array [Agent] of array [Line] of AgentLine;
  hrsp: array [Agent] of array [Line] of RspKind;
  hrspv: array [Agent] of array [Line] of Val;
  dbi: array [Agent] of array [Line] of SnpKind;
  drsp: array [Agent] of array [Line] of GoKind;
  drspv: array [Agent] of array [Line] of Val;

  -- NIC client, one request at a time
  nic_busy: boolean;

  -- slice
  row: Row;
  dat: Val;
  tr: array [Line] of Trk;
  mg: array [Line] of Merge;
  rq: array [Slot] of QEntry;
  nx: Pass;             -- pass chosen this cycle, empty between cycles
  s0: Pass;
  s1: Pass;
  s2: Pass;
  mem: array [Line] of Val;
  at_max: boolean;      -- invalid ways are not eligible

-- HELPERS

function IsReq(k: PKind): boolean;
begin
  return k = PCRd | k = PCWr | k = PCSt | k = PRdS | k = PRdO;
end;

function IsWb(k: PKind): boolean;
begin
  return k = PWbD | k = PWbC;
end;

function Resident(l: Line): boolean;
begin
  return (row.st = WC | row.st = WD) & row.tag = l;
end;

function HeldVic(l: Line): boolean;
begin
  return tr[l].kind = TVic;
end;

function Sharers(): 0..2;
var n: 0..2;
begin
  n := 0;
  for a: Agent do
    if row.sh[a] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function QCount(): Count;
var n: Count;
begin
  n := 0;
  for i: Slot do
    if rq[i].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure ClearPass(var p: Pass);
begin
  undefine p;
  p.k := PNone;
end;

procedure ClearTrk(l: Line);
begin
  undefine tr[l];
  tr[l].kind := TNone;
  tr[l].fill := FNone;
  tr[l].grant := false;
  tr[l].vdirty := false;
  for a: Agent do
    tr[l].bi[a] := false;
    tr[l].vsh[a] := false;
  endfor;
end;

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

procedure SendBi(a: Agent; l: Line; s: SnpKind);
begin
  assert dbi[a][l] = SkNone "second back-invalidate for one line";
  dbi[a][l] := s;
end;

procedure SendDrsp(a: Agent; l: Line; g: GoKind);
begin
  assert drsp[a][l] = DNone "second DRSP message for one line";
  drsp[a][l] := g;
  if g = DWbCmp then
    undefine drspv[a][l];
  else
    drspv[a][l] := dat;
  endif;
end;

-- VERSIONS

procedure Age(var v: Val);
begin
  if !isundefined(v) then
    v := (v + 1) % 2;
  endif;
end;

procedure AgePass(var p: Pass; l: Line);
begin
  if p.k != PNone then
    if p.ln = l then
      Age(p.v);
    endif;
  endif;
end;

-- A version counts the writes since the copy was taken, so a write ages every
-- copy of its line and leaves the writer at 0. States that differ only in how
-- many writes a line has seen are then one state.
procedure Write(l: Line);
begin
  Age(mem[l]);
  for a: Agent do
    Age(ag[a][l].v);
    Age(hrspv[a][l]);
    Age(drspv[a][l]);
  endfor;
  if row.st != WI then
    if row.tag = l then
      Age(dat);
    endif;
  endif;
  Age(tr[l].fv);
  Age(tr[l].vv);
  Age(mg[l].base);
  AgePass(nx, l);
  AgePass(s0, l);
  AgePass(s1, l);
  AgePass(s2, l);
end;

-- memory is dead while the line is dirty in the way or the victim record
procedure SetDirty();
begin
  row.st := WD;
  undefine mem[row.tag];
end;

procedure SetVictimDirty(l: Line; v: Val);
begin
  tr[l].vdirty := true;
  tr[l].vv := v;
  undefine mem[l];
end;

-- An agent drops an S or E copy, or stores to an E copy, only where the
-- slice can see it: when it answers a back-invalidate, sends a request or
-- evicts. Until then an agent that has dropped or stored acts exactly as one
-- that has not. One store per ownership keeps the version counter small.
procedure Drop(a: Agent; l: Line);
begin
  ag[a][l].st := CI;
  undefine ag[a][l].v;
end;

procedure Store(a: Agent; l: Line);
begin
  ag[a][l].st := CM;
  Write(l);
  ag[a][l].v := 0;
end;

function CanAct(a: Agent; l: Line; s: SnpKind; act: Act): boolean;
begin
  switch act
  case AsHeld:
    return true;
  case Dropped:
    return (ag[a][l].st = CS | ag[a][l].st = CE) & s = SkData;
  case Stored:
    return ag[a][l].st = CE;
  endswitch;
end;

-- RETRY QUEUE

-- remove a finished entry and close the gap, keeping age order
procedure QRemove(s: Slot);
begin
  for i: Slot do
    if i >= s & i < RQ - 1 then
      rq[i] := rq[i + 1];
    endif;
  endfor;
  undefine rq[RQ - 1];
  rq[RQ - 1].valid := false;
  if s0.k != PNone & IsReq(s0.k) & s0.slot > s then
    s0.slot := s0.slot - 1;
  endif;
  if s1.k != PNone & IsReq(s1.k) & s1.slot > s then
    s1.slot := s1.slot - 1;
  endif;
  if nx.k != PNone & IsReq(nx.k) & nx.slot > s then
    nx.slot := nx.slot - 1;
  endif;
end;

-- an older entry of the same line is waiting
function QOlder(l: Line; s: Slot): boolean;
begin
  for i: Slot do
    if i < s & rq[i].valid & !rq[i].inflight & rq[i].ln = l then
      return true;
    endif;
  endfor;
  return false;
end;

-- TRANSACTION COMPLETION

procedure Release(l: Line);
begin
  ClearTrk(l);
end;

-- snoops done and fill installed
procedure Continue(l: Line);
var a: Agent;
begin
  switch tr[l].kind
  case THost:
    a := tr[l].who;
    if tr[l].excl then
      for b: Agent do
        assert b = a | !row.sh[b] "GO_E with other sharers";
      endfor;
      row.own := true;
      row.sh[a] := true;
      SendDrsp(a, l, DGoE);
    else
      assert !row.own | row.sh[a] "GO_S while another agent owns";
      row.own := false;
      row.sh[a] := true;
      SendDrsp(a, l, DGoS);
    endif;
    tr[l].grant := true;
    undefine tr[l].excl;
    undefine tr[l].inv;
  case TNicRd:
    CheckNoHostOwner(l);
    assert dat = 0 "NIC read returns stale data";
    Release(l);
    nic_busy := false;
  case TNicWr:
    CheckNoHostCopy(l);
    assert dat = 0 "NIC write merges into stale data";
    Write(l);
    dat := 0;
    SetDirty();
    Release(l);
    nic_busy := false;
  case TStash:
    CheckNoHostCopy(l);
    Write(l);
    dat := 0;
    SetDirty();
    Release(l);
    nic_busy := false;
  case TVic:
    for b: Agent do
      assert ag[b][l].st = CI "victim released while a host copy exists";
    endfor;
    if tr[l].vdirty then
      mem[l] := tr[l].vv;
    endif;
    Release(l);
  endswitch;
end;

function Pending(l: Line): boolean;
begin
  return exists b: Agent do tr[l].bi[b] end;
end;

-- STAGE S2

-- way 0 may be taken as the victim of pass p
function Eligible(p: Pass): boolean;
begin
  if row.st = WI then
    return !at_max;
  endif;
  if row.st = WP then
    return false;
  endif;
  return !p.keep;
end;

-- evict the way and reserve it for l in P
procedure Allocate(l: Line; var vic: LineSet);
var m: Line;
begin
  if row.st != WI then
    m := row.tag;
    vic[m] := true;
    if Sharers() > 0 then
      assert tr[m].kind = TNone "victim line has a tracker entry";
      ClearTrk(m);
      tr[m].kind := TVic;
      tr[m].inv := true;
      if row.st = WD then
        SetVictimDirty(m, dat);
      endif;
      for a: Agent do
        if row.sh[a] then
          tr[m].vsh[a] := true;
          tr[m].bi[a] := true;
          SendBi(a, m, SkInv);
        endif;
      endfor;
    elsif row.st = WD then
      mem[m] := dat;
    endif;
  endif;
  undefine row;
  row.tag := l;
  row.st := WP;
  row.own := false;
  for a: Agent do
    row.sh[a] := false;
  endfor;
  undefine dat;
end;

procedure NewTrk(l: Line; k: Kind);
begin
  assert tr[l].kind = TNone "line already has a tracker entry";
  ClearTrk(l);
  tr[l].kind := k;
  tr[l].inv := false;
end;

procedure ExecReq(var p: Pass; var vic: LineSet);
var l: Line; a: Agent; excl: boolean; done: boolean; n: 0..2;
begin
  l := p.ln;
  done := true;
  if p.stall then
    done := false;
  elsif Resident(l) then
    switch p.k
    case PCRd:
      if row.own then
        NewTrk(l, TNicRd);
        tr[l].inv := false;
        for b: Agent do
          if row.sh[b] then
            tr[l].bi[b] := true;
            SendBi(b, l, SkData);
          endif;
        endfor;
      else
        CheckNoHostOwner(l);
        assert dat = 0 "NIC read hit returns stale data";
        nic_busy := false;
      endif;
    case PCWr, PCSt:
      if Sharers() > 0 then
        if p.k = PCWr then
          NewTrk(l, TNicWr);
        else
          NewTrk(l, TStash);
        endif;
        tr[l].inv := true;
        for b: Agent do
          if row.sh[b] then
            tr[l].bi[b] := true;
            SendBi(b, l, SkInv);
          endif;
        endfor;
      else
        CheckNoHostCopy(l);
        Write(l);
        SetDirty();
        if p.k = PCWr then
          -- merged in the data path later
          mg[l].valid := true;
          mg[l].base := dat;
        else
          dat := 0;
        endif;
        nic_busy := false;
      endif;
    case PRdS, PRdO:
      a := p.ag;
      excl := (p.k = PRdO);
      NewTrk(l, THost);
      tr[l].who := a;
      tr[l].excl := excl;
      tr[l].inv := excl;
      n := 0;
      for b: Agent do
        if b != a & row.sh[b] & (excl | row.own) then
          tr[l].bi[b] := true;
          n := n + 1;
          if excl then
            SendBi(b, l, SkInv);
          else
            SendBi(b, l, SkData);
          endif;
        endif;
      endfor;
      if !excl & row.own & row.sh[a] then
        row.own := false;
      endif;
      if n = 0 then
        Continue(l);
      endif;
    endswitch;
  else
    assert !(row.st = WP & row.tag = l) "pass reached a pending line unlocked";
    if Eligible(p) then
      Allocate(l, vic);
      switch p.k
      case PCSt:
        CheckNoHostCopy(l);
        Write(l);
        dat := 0;
        SetDirty();
        nic_busy := false;
      case PCRd:
        NewTrk(l, TNicRd);
        tr[l].fill := FWait;
      case PCWr:
        NewTrk(l, TNicWr);
        tr[l].fill := FWait;
      case PRdS, PRdO:
        NewTrk(l, THost);
        tr[l].who := p.ag;
        tr[l].excl := (p.k = PRdO);
        tr[l].inv := (p.k = PRdO);
        tr[l].fill := FWait;
      endswitch;
    else
      -- no eligible way
      switch p.k
      case PCRd:
        CheckNoHostOwner(l);
        assert mem[l] = 0 "uncached NIC read returns stale data";
        nic_busy := false;
      case PCWr, PCSt:
        CheckNoHostCopy(l);
        Write(l);
        mem[l] := 0;
        nic_busy := false;
      case PRdS, PRdO:
        done := false;
      endswitch;
    endif;
  endif;

  if done then
    for i: Slot do
      if i < p.slot then
        assert !(rq[i].valid & rq[i].ln = l) "request completes ahead of an older one to its line";
      endif;
    endfor;
    QRemove(p.slot);
  else
    rq[p.slot].inflight := false;
  endif;
end;

-- Host writebacks never retry. With the fix a writeback that met an older
-- pass waits in lookup until that pass has allocated, which the model takes as
-- a fresh tracker lookup in S2.
procedure ExecWb(var p: Pass);
var l: Line; a: Agent; held: boolean;
begin
  l := p.ln;
  a := p.ag;
  if FIX_WB then
    held := HeldVic(l);
  else
    held := p.stall & HeldVic(l);
  endif;
  if Resident(l) then
    if row.sh[a] then
      row.own := false;
    endif;
    row.sh[a] := false;
    if p.k = PWbD then
      dat := p.v;
      SetDirty();
    endif;
  elsif held then
    tr[l].vsh[a] := false;
    if p.k = PWbD then
      SetVictimDirty(l, p.v);
    endif;
  else
    error "host writeback found its line neither resident nor held";
  endif;
  SendDrsp(a, l, DWbCmp);
end;

procedure ExecRsp(var p: Pass);
var l: Line; a: Agent;
begin
  l := p.ln;
  a := p.ag;
  if tr[l].kind = TNone | !tr[l].bi[a] then
    error "unexpected snoop response";
  endif;
  if tr[l].inv & (p.rt = RS | p.rt = RSF) then
    error "RspS to an invalidate";
  endif;
  tr[l].bi[a] := false;
  if tr[l].kind = TVic then
    tr[l].vsh[a] := false;
    if p.rt = RIF then
      SetVictimDirty(l, p.v);
    endif;
  else
    row.own := false;
    if p.rt = RI | p.rt = RIF then
      row.sh[a] := false;
    endif;
    if p.rt = RIF | p.rt = RSF then
      dat := p.v;
      SetDirty();
    endif;
  endif;
  if !Pending(l) & tr[l].fill = FNone then
    Continue(l);
  endif;
end;

procedure ExecS2(var vic: LineSet);
var l: Line;
begin
  if s2.k = PNone then
    return;
  endif;
  l := s2.ln;
  if IsReq(s2.k) then
    ExecReq(s2, vic);
  elsif IsWb(s2.k) then
    ExecWb(s2);
  elsif s2.k = PRsp then
    ExecRsp(s2);
  elsif s2.k = PAck then
    if tr[l].kind != THost | !tr[l].grant | tr[l].who != s2.ag then
      error "unexpected GOAck";
    endif;
    Release(l);
  else
    assert tr[l].fill = FInPipe & row.st = WP & row.tag = l "fill install without a pending way";
    row.st := WC;
    dat := tr[l].fv;
    tr[l].fill := FNone;
    undefine tr[l].fv;
    if !Pending(l) then
      Continue(l);
    endif;
  endif;
end;

-- CLOCK

-- older-pass check of a younger pass y against an older pass o
procedure Against(var y: Pass; o: Pass; vic: LineSet);
begin
  if o.k = PNone then
    return;
  endif;
  if o.ln = y.ln | vic[y.ln] then
    y.stall := true;
  endif;
  if FIX_VICTIM & (IsReq(o.k) | o.k = PFill) then
    y.keep := true;
  endif;
end;

procedure Clock();
var vic: LineSet; none: LineSet;
begin
  for l: Line do
    vic[l] := false;
    none[l] := false;
  endfor;

  -- S0 lookups see the tracker before this cycle's allocation
  if s0.k != PNone & (IsReq(s0.k) | (!FIX_WB & IsWb(s0.k))) then
    s0.stall := tr[s0.ln].kind != TNone | mg[s0.ln].valid;
  endif;
  if s0.k != PNone & IsReq(s0.k) then
    s0.stall := s0.stall | QOlder(s0.ln, s0.slot);
    if row.st != WI then
      s0.keep := tr[row.tag].kind != TNone | (FIX_MERGE & mg[row.tag].valid);
    endif;
  endif;

  ExecS2(vic);

  -- older passes between the CAM stage and allocation
  if s0.k != PNone & IsReq(s0.k) then
    Against(s0, s1, none);
    Against(s0, s2, vic);
  endif;
  if s1.k != PNone & IsReq(s1.k) then
    Against(s1, s2, vic);
  endif;

  -- a pass that will retry has no use for its way
  if s0.k != PNone & IsReq(s0.k) then
    if s0.stall then
      s0.keep := false;
    endif;
  endif;
  if s1.k != PNone & IsReq(s1.k) then
    if s1.stall then
      s1.keep := false;
    endif;
  endif;

  -- a replay leaves the waiting set only as it enters S0
  if nx.k != PNone & IsReq(nx.k) then
    rq[nx.slot].inflight := true;
  endif;

  s2 := s1;
  s1 := s0;
  s0 := nx;
  ClearPass(nx);
end;

procedure NewPass(var p: Pass; k: PKind; l: Line);
begin
  undefine p;
  p.k := k;
  p.ln := l;
  p.stall := false;
  p.keep := false;
end;

-- a new request takes its retry queue entry on entry, so it keeps its age
procedure HostRequest(a: Agent; l: Line; k: PKind);
var s: Slot;
begin
  NewPass(nx, k, l);
  nx.ag := a;
  s := QCount();
  nx.slot := s;
  rq[s].valid := true;
  rq[s].k := k;
  rq[s].ln := l;
  rq[s].ag := a;
  rq[s].inflight := true;
end;

function SourceReady(): boolean;
begin
  return exists a: Agent do exists l: Line do
           hrsp[a][l] != RNone
         end end;
end;

function PipeBusy(): boolean;
begin
  return s0.k != PNone | s1.k != PNone | s2.k != PNone;
end;

-- S0 admits no pass to the set of the pass in S1, and both lines share a set
function CanEnter(): boolean;
begin
  return !SET_GAP | s0.k = PNone;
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
  if nic_busy then
    n := n + 1;
  endif;
  return n;
end;

-- STARTUP

startstate "reset"
begin
  for a: Agent do
    for l: Line do
      undefine ag[a][l];
      ag[a][l].st := CI;
      ag[a][l].req := RqNone;
      ag[a][l].wb := false;
      ag[a][l].snp := SkNone;
      hrsp[a][l] := RNone;
      undefine hrspv[a][l];
      dbi[a][l] := SkNone;
      drsp[a][l] := DNone;
      undefine drspv[a][l];
    endfor;
  endfor;
  nic_busy := false;
  undefine row;
  row.st := WI;
  row.own := false;
  for a: Agent do
    row.sh[a] := false;
  endfor;
  undefine dat;
  for l: Line do
    ClearTrk(l);
    undefine mg[l];
    mg[l].valid := false;
    mem[l] := 0;
  endfor;
  for i: Slot do
    undefine rq[i];
    rq[i].valid := false;
  endfor;
  ClearPass(nx);
  ClearPass(s0);
  ClearPass(s1);
  ClearPass(s2);
  at_max := false;
end;

-- PIPELINE CYCLES

-- The arbiter idles only when no message waits or none may enter. Idling
-- with one waiting is the same state as that message arriving a cycle later.
rule "cycle, no new pass"
  PipeBusy() & (!SourceReady() | !CanEnter())
==>
begin
  Clock();
end;

ruleset a: Agent; l: Line do

  rule "cycle, host response enters"
    hrsp[a][l] != RNone & CanEnter()
  ==>
  begin
    if hrsp[a][l] = RAck then
      NewPass(nx, PAck, l);
    else
      NewPass(nx, PRsp, l);
      nx.rt := hrsp[a][l];
      if hrsp[a][l] = RIF | hrsp[a][l] = RSF then
        nx.v := hrspv[a][l];
      endif;
    endif;
    nx.ag := a;
    hrsp[a][l] := RNone;
    undefine hrspv[a][l];
    Clock();
  end;

  -- A request or writeback enters S0 in the step that sends it. A wait in
  -- its channel adds no behaviour, because the agent could have sent it that
  -- much later and a back-invalidate may wait untaken meanwhile.
  rule "cycle, host RdShared enters"
    ag[a][l].st != CM & ag[a][l].req = RqNone & !ag[a][l].wb & Outstanding() < MAX_OUT &
    QCount() < RQ & CanEnter()
  ==>
  begin
    Drop(a, l);
    ag[a][l].req := RqShared;
    HostRequest(a, l, PRdS);
    Clock();
  end;

  rule "cycle, host RdOwn enters"
    ag[a][l].st != CM & ag[a][l].req = RqNone & !ag[a][l].wb & Outstanding() < MAX_OUT &
    QCount() < RQ & CanEnter()
  ==>
  begin
    if ag[a][l].st = CE then
      Drop(a, l);
    endif;
    ag[a][l].req := RqOwn;
    HostRequest(a, l, PRdO);
    Clock();
  end;

  rule "cycle, host DirtyEvict enters"
    ag[a][l].st = CE & ag[a][l].req = RqNone & !ag[a][l].wb & Outstanding() < MAX_OUT &
    CanEnter()
  ==>
  begin
    Store(a, l);
    NewPass(nx, PWbD, l);
    nx.ag := a;
    nx.v := ag[a][l].v;
    ag[a][l].wb := true;
    Drop(a, l);
    Clock();
  end;

  rule "cycle, host CleanEvict enters"
    CLEAN_EVICT & (ag[a][l].st = CS | ag[a][l].st = CE) & ag[a][l].req = RqNone & !ag[a][l].wb &
    Outstanding() < MAX_OUT & CanEnter()
  ==>
  begin
    NewPass(nx, PWbC, l);
    nx.ag := a;
    ag[a][l].wb := true;
    Drop(a, l);
    Clock();
  end;

endruleset;

ruleset l: Line do

  -- Memory may return the fill at any time, and the install pass enters as it
  -- does. Memory of a line with a fill in flight does not change, so the
  -- cycles a returned fill waits at the arbiter add no state.
  rule "cycle, fill install enters"
    tr[l].fill = FWait & CanEnter()
  ==>
  begin
    NewPass(nx, PFill, l);
    tr[l].fill := FInPipe;
    tr[l].fv := mem[l];
    Clock();
  end;

endruleset;

ruleset l: Line; k: PKind do

  rule "cycle, new NIC request enters"
    (k = PCRd | k = PCWr | (NIC_STASH & k = PCSt)) & !nic_busy & Outstanding() < MAX_OUT & QCount() < RQ & CanEnter()
  ==>
  var s: Slot;
  begin
    NewPass(nx, k, l);
    s := QCount();
    nx.slot := s;
    rq[s].valid := true;
    rq[s].k := k;
    rq[s].ln := l;
    undefine rq[s].ag;
    rq[s].inflight := true;
    nic_busy := true;
    Clock();
  end;

endruleset;

-- The wake condition is left free, so any waiting entry may replay.
ruleset i: Slot do

  rule "cycle, retry replays"
    rq[i].valid & !rq[i].inflight & CanEnter()
  ==>
  begin
    NewPass(nx, rq[i].k, rq[i].ln);
    if !isundefined(rq[i].ag) then
      nx.ag := rq[i].ag;
    endif;
    nx.slot := i;
    Clock();
  end;

endruleset;

-- PARTITION AT ITS MAXIMUM

-- The flag stands for the occupancy of the other slices, so it can change
-- between any two cycles.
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

-- MEMORY AND DATA PATH

ruleset l: Line do

  rule "partial write merge completes"
    mg[l].valid
  ==>
  begin
    dat := (mg[l].base + 1) % 2;
    undefine mg[l];
    mg[l].valid := false;
  end;

endruleset;

-- HOST AGENTS

procedure Answer(a: Agent; l: Line; act: Act);
begin
  if act = Dropped then
    Drop(a, l);
  elsif act = Stored then
    Store(a, l);
  endif;
  if ag[a][l].st = CM then
    if ag[a][l].snp = SkInv then
      hrsp[a][l] := RIF;
    else
      hrsp[a][l] := RSF;
    endif;
    hrspv[a][l] := ag[a][l].v;
  elsif ag[a][l].snp = SkData & ag[a][l].st != CI then
    hrsp[a][l] := RS;
  else
    hrsp[a][l] := RI;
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

  rule "agent takes DRSP"
    drsp[a][l] != DNone & (drsp[a][l] = DWbCmp | hrsp[a][l] = RNone)
  ==>
  begin
    switch drsp[a][l]
    case DGoS:
      if ag[a][l].req != RqShared then
        error "unexpected GO_S";
      endif;
      ag[a][l].st := CS;
    case DGoE:
      if ag[a][l].req != RqOwn then
        error "unexpected GO_E";
      endif;
      ag[a][l].st := CE;
    case DWbCmp:
      if !ag[a][l].wb then
        error "unexpected WbCmp";
      endif;
      ag[a][l].wb := false;
      -- a held back-invalidate is answered at once
      if ag[a][l].snp != SkNone & hrsp[a][l] = RNone then
        Answer(a, l, AsHeld);
      endif;
    endswitch;
    if drsp[a][l] != DWbCmp then
      ag[a][l].v := drspv[a][l];
      ag[a][l].req := RqNone;
      hrsp[a][l] := RAck;
    endif;
    drsp[a][l] := DNone;
    undefine drspv[a][l];
  end;

endruleset;

ruleset a: Agent; l: Line; act: Act do

  -- a back-invalidate is held only while the agent's writeback is outstanding
  rule "agent takes back-invalidate"
    dbi[a][l] != SkNone & (ag[a][l].wb | hrsp[a][l] = RNone) &
    (act = AsHeld | (!ag[a][l].wb & CanAct(a, l, dbi[a][l], act)))
  ==>
  begin
    if ag[a][l].snp != SkNone then
      error "second back-invalidate for one line";
    endif;
    ag[a][l].snp := dbi[a][l];
    dbi[a][l] := SkNone;
    if !ag[a][l].wb then
      Answer(a, l, act);
    endif;
  end;

  -- only when the HRSP slot still held a GOAck at WbCmp
  rule "agent answers held back-invalidate"
    ag[a][l].snp != SkNone & !ag[a][l].wb & hrsp[a][l] = RNone &
    CanAct(a, l, ag[a][l].snp, act)
  ==>
  begin
    Answer(a, l, act);
  end;

endruleset;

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
      (ag[a][l].st != CI | drsp[a][l] = DGoS | drsp[a][l] = DGoE) ->
        ((Resident(l) & row.sh[a]) | (HeldVic(l) & tr[l].vsh[a]))
    end
  end;

invariant "owner recorded"
  forall l: Line do
    forall a: Agent do
      (ag[a][l].st = CE | ag[a][l].st = CM) ->
        ((Resident(l) & row.own & row.sh[a]) | (HeldVic(l) & tr[l].vsh[a]))
    end
  end;

invariant "memory holds the last write of an uncached line"
  forall l: Line do
    (!(row.st != WI & row.tag = l) & !HeldVic(l)) -> mem[l] = 0
  end;

liveness "quiescent state reachable"
  !CHECK_LIVE |
  !PipeBusy() & !nic_busy &
  (forall i: Slot do !rq[i].valid end) &
  (forall l: Line do tr[l].kind = TNone & !mg[l].valid end) &
  (forall a: Agent do forall l: Line do
     hrsp[a][l] = RNone &
     dbi[a][l] = SkNone & drsp[a][l] = DNone &
     ag[a][l].req = RqNone & !ag[a][l].wb & ag[a][l].snp = SkNone
   end end);
