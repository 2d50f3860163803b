-- CONFIGURATION

const
  PORTS: 3;             -- client ports, each with one miss at a time
  TRK: 3;               -- tracker entries
  TRK_OWED: true;       -- a walker write-back or host allocation that finds no entry is owed the next one
  OWED_WITHHOLD: false; -- the client withhold also stops an owed pass
  LATE_MAX: 2;          -- client passes that shut out a waiting pass before the wait check fails

type
  Port: scalarset(PORTS);
  Src: enum { Host, Walker };
  Count: 0..TRK;
  Late: 0..LATE_MAX;
  Use: enum { Idle, Waiting, Holding };

var
  busy: Count;                    -- entries in use
  cl: array [Port] of Use;        -- client misses
  wh: boolean;                    -- a waiting client pass withholds free entries
  whp: Port;                      -- the withholding pass
  src: array [Src] of Use;        -- host request allocation and walker write-back
  first: Src;                     -- of two waiting passes, the one that began first
  late: array [Src] of Late;      -- client passes that shut out a waiting pass

-- ENTRY RULES

function Owed(): boolean;
begin
  return TRK_OWED & exists s: Src do src[s] = Waiting end;
end;

-- A client miss takes no entry while another client pass withholds them or,
-- with TRK_OWED, while a walker write-back or host allocation waits.
function ClientOk(p: Port): boolean;
begin
  return busy < TRK & (!wh | whp = p) & !Owed();
end;

-- Without TRK_OWED the withhold stops walker and host passes too, because
-- only a client pass can be the withholder.
function SrcOk(s: Src): boolean;
begin
  if TRK_OWED then
    return busy < TRK & (!OWED_WITHHOLD | !wh) &
           !(exists t: Src do t != s & src[t] = Waiting & src[s] = Waiting & first = t end);
  else
    return busy < TRK & !wh;
  endif;
end;

function Holders(): 0..PORTS + 2;
var n: 0..PORTS + 2;
begin
  n := 0;
  for p: Port do
    if cl[p] = Holding then
      n := n + 1;
    endif;
  endfor;
  for s: Src do
    if src[s] = Holding then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- One client pass, first or replayed. The oldest pass that finds no entry
-- withholds the entries that free up until it has taken one.
procedure ClientPass(p: Port);
var before: array [Src] of boolean;
begin
  for s: Src do
    before[s] := src[s] = Waiting & SrcOk(s);
  endfor;

  if ClientOk(p) then
    busy := busy + 1;
    cl[p] := Holding;
    if wh & whp = p then
      wh := false;
      undefine whp;
    endif;
  else
    cl[p] := Waiting;
    if !wh then
      wh := true;
      whp := p;
    endif;
  endif;

  -- the pass took the entry or the turn that a waiting pass could have had
  for s: Src do
    if before[s] & !SrcOk(s) & late[s] < LATE_MAX then
      late[s] := late[s] + 1;
    endif;
  endfor;
end;

-- STARTUP

startstate "reset"
begin
  busy := 0;
  for p: Port do
    cl[p] := Idle;
  endfor;
  wh := false;
  undefine whp;
  for s: Src do
    src[s] := Idle;
    late[s] := 0;
  endfor;
  undefine first;
end;

-- CLIENT MISSES

ruleset p: Port do

  rule "client miss"
    cl[p] = Idle
  ==>
  begin
    ClientPass(p);
  end;

  -- A waiting miss is replayed at any time, which covers every wake order.
  rule "client miss replayed"
    cl[p] = Waiting
  ==>
  begin
    ClientPass(p);
  end;

  rule "client entry released"
    cl[p] = Holding
  ==>
  begin
    busy := busy - 1;
    cl[p] := Idle;
  end;

endruleset;

-- HOST ALLOCATIONS AND WALKER WRITE-BACKS

ruleset s: Src do

  -- a pass that fails again changes nothing and is left out
  rule "pass needs an entry"
    src[s] = Idle | (src[s] = Waiting & SrcOk(s))
  ==>
  begin
    if SrcOk(s) then
      busy := busy + 1;
      src[s] := Holding;
      late[s] := 0;
      undefine first;
    else
      if exists t: Src do t != s & src[t] = Waiting end then
        for t: Src do
          if t != s then
            first := t;
          endif;
        endfor;
      endif;
      src[s] := Waiting;
    endif;
  end;

  rule "entry released"
    src[s] = Holding
  ==>
  begin
    busy := busy - 1;
    src[s] := Idle;
  end;

endruleset;

-- PROPERTIES

invariant "entries counted"
  busy = Holders();

invariant "walker and host passes wait for a bounded number of client passes"
  forall s: Src do late[s] < LATE_MAX end;
