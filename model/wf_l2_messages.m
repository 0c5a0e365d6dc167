const
  AGENT_COUNT: 2;
  LINE_COUNT: 2;
  GEN_COUNT: 1;                    -- generations of the one MSHR
  CORE_DEPTH: 2;                   -- core requests held by one L2
  OP_LIMIT: 4;                     -- core requests per run
  BINV_LIMIT: 1;                   -- back-invalidations per run
  QUERY_LIMIT: 1;                  -- recoveries per run
  POISON_LIMIT: 0;                 -- memory lines that go bad per run
  TIMEOUT_LIMIT: 0;                -- forwards that the home times out per run
  HOLD_EXPIRY: true;               -- a held pair is released once no late data can come
  WB_NODATA: false;                -- fault: the writeback entry answers forwards with NODATA
  UPG_KEPT: false;                 -- fault: a UPG whose line is taken is not converted
  ACK_FIRST: false;                -- fault: COMP_ACK leaves before the fill performs its requests
  VICTIM_GAP: false;               -- fault: a victim leaves the array a step before it enters the writeback entry

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Gen: scalarset(GEN_COUNT);
  Slot: 0..CORE_DEPTH - 1;

  CacheState: enum { CS_I, CS_S, CS_E, CS_O, CS_M };
  CoreOp: enum { OP_LOAD, OP_STORE };
  RequestOp: enum { REQ_NONE, REQ_GETS, REQ_GETX, REQ_UPG, REQ_PUTX };
  SnoopOp: enum { SNP_NONE, SNP_FWD_S, SNP_FWD_X, SNP_INV, SNP_BINV, SNP_QUERY };
  ResponseOut: enum { RO_NONE, RO_COMP, RO_COMP_UPG, RO_WB_GO, RO_WB_STALE, RO_WB_ERR };
  DataInKind: enum { DI_NONE, DI_WB, DI_BINV };
  FilterState: enum { FS_I, FS_S, FS_EM, FS_O };
  Phase: enum { PH_IDLE, PH_SNOOP, PH_ACK, PH_WB, PH_BINV, PH_QUERY };

  -- L2 STATE

  -- Every data value is a flag that says whether the copy holds every store
  -- made to its line so far. A store keeps the flag of the copy it merges into,
  -- because the core writes half a line.
  CoreRequest: record
    valid: boolean;
    line: Line;
    op: CoreOp;
    behind: boolean;               -- a fill already left it behind
  end;

  WayEntry: record
    line: Line;                    -- undefined when empty, kept while reserved
    state: CacheState;
    current: boolean;
    poison: boolean;
  end;

  WritebackEntry: record
    busy: boolean;
    line: Line;
    state: CacheState;             -- M, O, or I once a snoop took it
    current: boolean;
    poison: boolean;
  end;

  Mshr: record
    busy: boolean;
    line: Line;
    op: RequestOp;
    gen: Gen;
    converted: boolean;            -- UPG whose line was taken
    comp: boolean;
    grant: CacheState;
    forwarded: boolean;
    current: boolean;              -- forwarded data
    poison: boolean;
  end;

  Transit: record
    valid: boolean;
    line: Line;
    state: CacheState;
    current: boolean;
    poison: boolean;
  end;

  -- CHANNELS

  Request: record
    op: RequestOp;
    gen: Gen;
  end;

  Snoop: record
    op: SnoopOp;
    requester: Agent;              -- forwards only
    gen: Gen;
  end;

  ResponseOutMessage: record
    kind: ResponseOut;
    grant: CacheState;             -- COMP only
  end;

  DataMessage: record
    valid: boolean;
    grant: CacheState;
    current: boolean;
    poison: boolean;
    failed: boolean;               -- error DAT, DAT out only
  end;

  DataInMessage: record
    kind: DataInKind;
    current: boolean;
    poison: boolean;
  end;

  -- HOME STATE

  Entry: record
    state: FilterState;
    owner: Agent;
    sharers: array[Agent] of boolean;
  end;

  Tracker: record
    phase: Phase;
    op: RequestOp;
    requester: Agent;
    waiting: array[Agent] of boolean;
    forwardedTo: Agent;
    ownerData: boolean;
    ownerLost: boolean;
    grant: CacheState;
    answers: array[Agent] of CacheState;
  end;

  Memory: record
    current: boolean;
    poison: boolean;
  end;

var
  cores: array[Agent] of array[Slot] of CoreRequest;
  ways: array[Agent] of WayEntry;
  writebacks: array[Agent] of WritebackEntry;
  mshrs: array[Agent] of Mshr;
  held: array[Agent] of array[Gen] of array[Line] of boolean;
  transits: array[Agent] of Transit;

  requests: array[Agent] of array[Line] of Request;
  snoops: array[Agent] of array[Line] of Snoop;
  responsesOut: array[Agent] of array[Line] of ResponseOutMessage;
  dataOut: array[Agent] of array[Line] of DataMessage;
  forwards: array[Agent] of array[Line] of array[Gen] of DataMessage;
  acks: array[Agent] of array[Line] of boolean;
  dataIn: array[Agent] of array[Line] of DataInMessage;

  entries: array[Line] of Entry;
  trackers: array[Line] of Tracker;
  memory: array[Line] of Memory;
  failedMask: array[Agent] of boolean;

  opsLeft: 0..OP_LIMIT;
  binvLeft: 0..BINV_LIMIT;
  queryLeft: 0..QUERY_LIMIT;
  poisonLeft: 0..POISON_LIMIT;
  timeoutsLeft: 0..TIMEOUT_LIMIT;

-- L2 HELPERS

function WayHolds(a: Agent; l: Line): boolean;
begin
  return !isundefined(ways[a].line) & ways[a].line = l;
end;

function WritebackHolds(a: Agent; l: Line): boolean;
begin
  return writebacks[a].busy & writebacks[a].line = l;
end;

function MshrOn(a: Agent; l: Line): boolean;
begin
  return mshrs[a].busy & mshrs[a].line = l;
end;

function TransitHolds(a: Agent; l: Line): boolean;
begin
  return transits[a].valid & transits[a].line = l;
end;

-- The state that snoops see. A victim in transit is in neither place.
function StateOf(a: Agent; l: Line): CacheState;
begin
  if WayHolds(a, l) then
    return ways[a].state;
  elsif WritebackHolds(a, l) then
    return writebacks[a].state;
  endif;
  return CS_I;
end;

function Head(a: Agent; l: Line): 0..CORE_DEPTH;
begin
  for s: Slot do
    if cores[a][s].valid & cores[a][s].line = l then
      return s;
    endif;
  end;
  return CORE_DEPTH;
end;

procedure RemoveRequest(a: Agent; s: Slot);
begin
  for t: Slot do
    if t >= s & t < CORE_DEPTH - 1 then
      cores[a][t] := cores[a][t + 1];
    endif;
  end;
  undefine cores[a][CORE_DEPTH - 1];
  cores[a][CORE_DEPTH - 1].valid := false;
end;

procedure ClearWay(a: Agent);
begin
  undefine ways[a];
  ways[a].state := CS_I;
end;

-- A taken line leaves an empty way, unless the way is reserved for the
-- MSHR's own line.
procedure TakeFromWay(a: Agent);
var
  l: Line;
begin
  l := ways[a].line;
  ClearWay(a);
  if MshrOn(a, l) then
    ways[a].line := l;
  endif;
end;

procedure ClearWriteback(a: Agent);
begin
  undefine writebacks[a];
  writebacks[a].busy := false;
end;

procedure ClearMshr(a: Agent);
begin
  undefine mshrs[a];
  mshrs[a].busy := false;
end;

procedure ClearTransit(a: Agent);
begin
  undefine transits[a];
  transits[a].valid := false;
end;

procedure ClearForward(a: Agent; l: Line; g: Gen);
begin
  undefine forwards[a][l][g];
  forwards[a][l][g].valid := false;
end;

-- A store makes every other copy of its line stale: arrays, writeback
-- entries, MSHR buffers, memory and data in flight.
-- A store of an agent in the mask reaches nobody else.
procedure Store(a: Agent; l: Line);
begin
  if failedMask[a] then
    return;
  endif;
  for b: Agent do
    if b != a & WayHolds(b, l) & !isundefined(ways[b].current) then
      ways[b].current := false;
    endif;
    if WritebackHolds(b, l) & writebacks[b].state != CS_I then
      writebacks[b].current := false;
    endif;
    if TransitHolds(b, l) then
      transits[b].current := false;
    endif;
    if MshrOn(b, l) & mshrs[b].forwarded then
      mshrs[b].current := false;
    endif;
    if dataOut[b][l].valid & !dataOut[b][l].failed then
      dataOut[b][l].current := false;
    endif;
    for g: Gen do
      if forwards[b][l][g].valid then
        forwards[b][l][g].current := false;
      endif;
    end;
    if dataIn[b][l].kind != DI_NONE & !isundefined(dataIn[b][l].current) then
      dataIn[b][l].current := false;
    endif;
  end;
  memory[l].current := false;
end;

procedure Perform(a: Agent; s: Slot);
begin
  alias w: ways[a] do
    -- An agent in the mask has stopped as far as the home is concerned,
    -- and its own core is not checked.
    if cores[a][s].op = OP_LOAD then
      assert w.current | w.poison | failedMask[a] "load returns a stale value";
    else
      assert w.state = CS_E | w.state = CS_M "store performed without ownership";
      w.state := CS_M;
      Store(a, cores[a][s].line);
    endif;
    RemoveRequest(a, s);
  end;
end;

procedure SendRequest(a: Agent; l: Line; op: RequestOp);
begin
  assert requests[a][l].op = REQ_NONE "second request from one agent for one line";
  assert !(MshrOn(a, l) & WritebackHolds(a, l)) "MSHR and writeback entry on one line";
  requests[a][l].op := op;
  if op != REQ_PUTX then
    requests[a][l].gen := mshrs[a].gen;
  endif;
end;

procedure EnterWriteback(a: Agent; l: Line; state: CacheState; current: boolean; poison: boolean);
begin
  assert !writebacks[a].busy "writeback entry taken twice";
  writebacks[a].busy := true;
  writebacks[a].line := l;
  writebacks[a].state := state;
  writebacks[a].current := current;
  writebacks[a].poison := poison;
end;

-- HOME HELPERS

procedure ClearEntry(var e: Entry);
begin
  e.state := FS_I;
  undefine e.owner;
  for a: Agent do
    e.sharers[a] := false;
  end;
end;

function HasOwner(e: Entry): boolean;
begin
  return (e.state = FS_EM | e.state = FS_O) & !isundefined(e.owner);
end;

function IsOwner(e: Entry; a: Agent): boolean;
begin
  return HasOwner(e) & e.owner = a;
end;

function Lists(e: Entry; a: Agent): boolean;
begin
  return e.state != FS_I & (e.sharers[a] | IsOwner(e, a));
end;

function NoSharers(e: Entry): boolean;
begin
  return forall a: Agent do !e.sharers[a] end;
end;

procedure MakeOwner(var e: Entry; a: Agent);
begin
  ClearEntry(e);
  e.state := FS_EM;
  e.owner := a;
end;

procedure Retire(l: Line);
begin
  undefine trackers[l];
  trackers[l].phase := PH_IDLE;
end;

procedure ClearWaiting(l: Line);
begin
  for a: Agent do
    trackers[l].waiting[a] := false;
  end;
end;

function NobodyWaiting(l: Line): boolean;
begin
  return forall a: Agent do !trackers[l].waiting[a] end;
end;

function Waiting(l: Line; a: Agent): boolean;
begin
  return (trackers[l].phase = PH_SNOOP | trackers[l].phase = PH_BINV | trackers[l].phase = PH_QUERY)
    & trackers[l].waiting[a];
end;

procedure SendSnoop(l: Line; a: Agent; op: SnoopOp);
begin
  if !failedMask[a] then
    assert snoops[a][l].op = SNP_NONE "second snoop to one agent and line";
    snoops[a][l].op := op;
    undefine snoops[a][l].requester;
    undefine snoops[a][l].gen;
    trackers[l].waiting[a] := true;
  endif;
end;

procedure Reply(a: Agent; l: Line; kind: ResponseOut);
begin
  assert responsesOut[a][l].kind = RO_NONE "second RSP out to one agent and line";
  responsesOut[a][l].kind := kind;
  undefine responsesOut[a][l].grant;
end;

procedure SendMemoryData(a: Agent; l: Line; grant: CacheState; poison: boolean; refused: boolean);
begin
  assert !dataOut[a][l].valid "second DAT out to one agent and line";
  dataOut[a][l].valid := true;
  dataOut[a][l].grant := grant;
  dataOut[a][l].failed := refused;
  if refused then
    undefine dataOut[a][l].current;
    dataOut[a][l].poison := true;
  else
    dataOut[a][l].current := memory[l].current;
    dataOut[a][l].poison := memory[l].poison | poison;
  endif;
end;

-- A requester in the mask starts no COMP_ACK wait. It stays listed as owner
-- of what it was granted, so the failed-owner rules cover the line.
procedure Complete(l: Line);
var
  r: Agent;
begin
  alias t: trackers[l] do
    r := t.requester;
    if !isundefined(t.forwardedTo) & t.ownerData then
      Reply(r, l, RO_COMP);
      responsesOut[r][l].grant := t.grant;
    elsif t.op = REQ_UPG then
      Reply(r, l, RO_COMP_UPG);
    else
      SendMemoryData(r, l, t.grant, t.ownerLost, false);
    endif;
    if failedMask[r] then
      Retire(l);
    else
      undefine t;
      t.phase := PH_ACK;
      t.requester := r;
    endif;
  end;
end;

-- PROTOCOL TABLE

procedure Serve(l: Line; op: RequestOp; r: Agent; g: Gen);
var
  e: Entry;
  owner: Agent;
begin
  e := entries[l];
  alias t: trackers[l] do
    undefine t;
    t.op := op;
    t.requester := r;
    t.ownerLost := false;
    ClearWaiting(l);

    switch op
    case REQ_PUTX:
      if IsOwner(e, r) then
        if e.state = FS_EM | NoSharers(e) then
          ClearEntry(entries[l]);
        else
          entries[l].state := FS_S;
          undefine entries[l].owner;
        endif;
        Reply(r, l, RO_WB_GO);
        t.phase := PH_WB;
      else
        Reply(r, l, RO_WB_STALE);
        Retire(l);
      endif;

    case REQ_GETS:
      t.grant := CS_S;
      if e.state = FS_I then
        MakeOwner(entries[l], r);
        t.grant := CS_E;
      elsif e.state = FS_S then
        entries[l].sharers[r] := true;
      elsif IsOwner(e, r) then
        if NoSharers(e) then
          MakeOwner(entries[l], r);
          t.grant := CS_E;
        else
          entries[l].state := FS_S;
          undefine entries[l].owner;
          entries[l].sharers[r] := true;
        endif;
      else
        owner := e.owner;
        entries[l].state := FS_O;
        entries[l].sharers[r] := true;
        t.forwardedTo := owner;
        t.ownerData := false;
        if failedMask[owner] then
          t.ownerLost := true;
          memory[l].poison := true;
        else
          SendSnoop(l, owner, SNP_FWD_S);
          snoops[owner][l].requester := r;
          snoops[owner][l].gen := g;
        endif;
      endif;
      t.phase := PH_SNOOP;
      if NobodyWaiting(l) then
        Complete(l);
      endif;

    case REQ_GETX, REQ_UPG:
      if op = REQ_UPG & Lists(e, r) then
        for a: Agent do
          if a != r & Lists(e, a) then
            SendSnoop(l, a, SNP_INV);
          endif;
        end;
      else
        t.op := REQ_GETX;
        if HasOwner(e) & !IsOwner(e, r) then
          owner := e.owner;
          t.forwardedTo := owner;
          t.ownerData := false;
          if failedMask[owner] then
            t.ownerLost := true;
            memory[l].poison := true;
          else
            SendSnoop(l, owner, SNP_FWD_X);
            snoops[owner][l].requester := r;
            snoops[owner][l].gen := g;
          endif;
        endif;
        for a: Agent do
          if a != r & e.sharers[a] then
            SendSnoop(l, a, SNP_INV);
          endif;
        end;
      endif;
      MakeOwner(entries[l], r);
      t.grant := CS_M;
      t.phase := PH_SNOOP;
      if NobodyWaiting(l) then
        Complete(l);
      endif;
    endswitch;
  end;
end;

-- A failed owner counts as lost wherever it is listed. With no owner found
-- and an agent in the mask, memory is poisoned.
procedure Rebuild(l: Line);
var
  owners: 0..AGENT_COUNT;
begin
  alias t: trackers[l] do
    ClearEntry(entries[l]);
    owners := 0;
    for a: Agent do
      if !isundefined(t.answers[a]) then
        switch t.answers[a]
        case CS_M, CS_E:
          owners := owners + 1;
          entries[l].owner := a;
          if entries[l].state != FS_O then
            entries[l].state := FS_EM;
          endif;
        case CS_O:
          owners := owners + 1;
          entries[l].owner := a;
          entries[l].state := FS_O;
        case CS_S:
          entries[l].sharers[a] := true;
        else
        endswitch;
      endif;
    end;
    assert owners <= 1 "QUERY answers name two owners";
    if owners = 0 & !NoSharers(entries[l]) then
      entries[l].state := FS_S;
    endif;
    if entries[l].state = FS_EM then
      assert NoSharers(entries[l]) "QUERY answers give S beside an exclusive copy";
    endif;
    if owners = 0 & exists a: Agent do failedMask[a] end then
      memory[l].poison := true;
    endif;
    Retire(l);
  end;
end;

procedure SnoopAnswered(l: Line; a: Agent);
begin
  alias t: trackers[l] do
    t.waiting[a] := false;
    if NobodyWaiting(l) then
      switch t.phase
      case PH_SNOOP:
        Complete(l);
      case PH_BINV:
        if t.ownerLost then
          memory[l].poison := true;
        endif;
        Retire(l);
      case PH_QUERY:
        Rebuild(l);
      else
        error "snoop answer in a phase without snoops";
      endswitch;
    endif;
  end;
end;

-- Snoop answers are taken by the home in the step in which the agent sends
-- them. An answer from an agent whose snoop has timed out is dropped.
procedure Answer(a: Agent; l: Line; forwarded: boolean; state: CacheState);
begin
  alias t: trackers[l] do
    if failedMask[a] & !Waiting(l, a) then
      return;
    endif;
    assert Waiting(l, a) "snoop answer nobody waits for";
    if t.phase = PH_SNOOP & !isundefined(t.forwardedTo) then
      if t.forwardedTo = a then
        t.ownerData := forwarded;
      endif;
    endif;
    if t.phase = PH_QUERY then
      t.answers[a] := state;
    endif;
    SnoopAnswered(l, a);
  end;
end;

procedure Forward(a: Agent; l: Line; grant: CacheState; current: boolean; poison: boolean);
var
  r: Agent;
  g: Gen;
begin
  r := snoops[a][l].requester;
  g := snoops[a][l].gen;
  assert !forwards[r][l][g].valid "second forward with one id";
  forwards[r][l][g].valid := true;
  forwards[r][l][g].grant := grant;
  forwards[r][l][g].current := current;
  forwards[r][l][g].poison := poison;
  forwards[r][l][g].failed := false;
end;

procedure SendDataIn(a: Agent; l: Line; kind: DataInKind; current: boolean; poison: boolean);
begin
  assert dataIn[a][l].kind = DI_NONE "second DAT in from one agent and line";
  dataIn[a][l].kind := kind;
  dataIn[a][l].current := current;
  dataIn[a][l].poison := poison;
end;

-- FILL

-- The fill performs the requests waiting on its line in order, as far as the
-- grant allows, and only then sends COMP_ACK, so the next snoop cannot take
-- the line from under them.
procedure Fill(a: Agent; grant: CacheState; current: boolean; poison: boolean);
var
  l: Line;
  s: 0..CORE_DEPTH;
  stop: boolean;
begin
  l := mshrs[a].line;
  assert WayHolds(a, l) "fill without its reserved way";
  ways[a].state := grant;
  ways[a].current := current;
  ways[a].poison := poison;
  stop := ACK_FIRST;
  s := Head(a, l);
  while !stop & s < CORE_DEPTH do
    if cores[a][s].op = OP_LOAD | ways[a].state = CS_E | ways[a].state = CS_M then
      cover "fill: fill performs a STORE" cores[a][s].op = OP_STORE;
      Perform(a, s);
      s := Head(a, l);
    else
      cover "fill: S fill leaves a STORE behind" grant = CS_S;
      stop := true;
    endif;
  end;
  for t: Slot do
    if cores[a][t].valid & cores[a][t].line = l then
      assert !cores[a][t].behind "core request left behind by two fills";
      cores[a][t].behind := true;
    endif;
  end;
  acks[a][l] := true;
  ClearMshr(a);
end;

-- An error DAT answers the waiting requests with an error and frees the MSHR
-- and its way.
procedure FailRequests(a: Agent);
var
  l: Line;
  s: 0..CORE_DEPTH;
begin
  l := mshrs[a].line;
  s := Head(a, l);
  while s < CORE_DEPTH do
    RemoveRequest(a, s);
    s := Head(a, l);
  end;
  ClearMshr(a);
  ClearWay(a);
end;

procedure TryFill(a: Agent);
begin
  if mshrs[a].comp & mshrs[a].forwarded then
    Fill(a, mshrs[a].grant, mshrs[a].current, mshrs[a].poison);
  endif;
end;

-- STARTSTATE

procedure Reset();
begin
  for a: Agent do
    for s: Slot do
      undefine cores[a][s];
      cores[a][s].valid := false;
    end;
    ClearWay(a);
    ClearWriteback(a);
    ClearMshr(a);
    ClearTransit(a);
    failedMask[a] := false;
    for l: Line do
      for g: Gen do
        held[a][g][l] := false;
        ClearForward(a, l, g);
      end;
      undefine requests[a][l];
      requests[a][l].op := REQ_NONE;
      undefine snoops[a][l];
      snoops[a][l].op := SNP_NONE;
      undefine responsesOut[a][l];
      responsesOut[a][l].kind := RO_NONE;
      undefine dataOut[a][l];
      dataOut[a][l].valid := false;
      acks[a][l] := false;
      undefine dataIn[a][l];
      dataIn[a][l].kind := DI_NONE;
    end;
  end;
  for l: Line do
    ClearEntry(entries[l]);
    Retire(l);
    memory[l].current := true;
    memory[l].poison := false;
  end;
  opsLeft := OP_LIMIT;
  binvLeft := BINV_LIMIT;
  queryLeft := QUERY_LIMIT;
  poisonLeft := POISON_LIMIT;
  timeoutsLeft := TIMEOUT_LIMIT;
end;

startstate "reset"
begin
  Reset();
end;

-- CORE

-- An agent in the mask issues nothing new. Requests it sent before are
-- still served or refused.
ruleset a: Agent; l: Line; op: CoreOp do
  rule "core issues request"
    opsLeft > 0 & !failedMask[a] & !cores[a][CORE_DEPTH - 1].valid
  ==>
  var
    s: 0..CORE_DEPTH;
  begin
    s := 0;
    while cores[a][s].valid do
      s := s + 1;
    end;
    cores[a][s].valid := true;
    cores[a][s].line := l;
    cores[a][s].op := op;
    cores[a][s].behind := false;
    opsLeft := opsLeft - 1;
  end;
end;

ruleset a: Agent; l: Line do
  rule "core request hits"
    Head(a, l) < CORE_DEPTH & !MshrOn(a, l) & WayHolds(a, l)
    & (ways[a].state = CS_E | ways[a].state = CS_M
       | (cores[a][Head(a, l)].op = OP_LOAD & ways[a].state != CS_I))
  ==>
  begin
    Perform(a, Head(a, l));
  end;
end;

-- A miss needs the MSHR, a generation not held for its line, no PUTX of its
-- line outstanding and, for an M or O victim, the writeback entry.
ruleset a: Agent; l: Line; g: Gen do
  rule "core request misses"
    Head(a, l) < CORE_DEPTH & !mshrs[a].busy & !WritebackHolds(a, l)
    & !held[a][g][l]
    & !(WayHolds(a, l) & ways[a].state != CS_I)
    & !(!isundefined(ways[a].line) & (ways[a].state = CS_M | ways[a].state = CS_O)
        & (writebacks[a].busy | transits[a].valid))
  ==>
  var
    op: CoreOp;
  begin
    op := cores[a][Head(a, l)].op;
    -- Victim
    if !isundefined(ways[a].line) & (ways[a].state = CS_M | ways[a].state = CS_O) then
      if VICTIM_GAP then
        transits[a].valid := true;
        transits[a].line := ways[a].line;
        transits[a].state := ways[a].state;
        transits[a].current := ways[a].current;
        transits[a].poison := ways[a].poison;
      else
        EnterWriteback(a, ways[a].line, ways[a].state, ways[a].current, ways[a].poison);
        SendRequest(a, writebacks[a].line, REQ_PUTX);
      endif;
    endif;
    ClearWay(a);
    ways[a].line := l;

    mshrs[a].busy := true;
    mshrs[a].line := l;
    mshrs[a].gen := g;
    mshrs[a].converted := false;
    mshrs[a].comp := false;
    mshrs[a].forwarded := false;
    if op = OP_LOAD then
      mshrs[a].op := REQ_GETS;
    else
      mshrs[a].op := REQ_GETX;
    endif;
    SendRequest(a, l, mshrs[a].op);
  end;

  rule "core STORE upgrades"
    Head(a, l) < CORE_DEPTH & !mshrs[a].busy & !held[a][g][l]
    & cores[a][Head(a, l)].op = OP_STORE
    & WayHolds(a, l) & (ways[a].state = CS_S | ways[a].state = CS_O)
  ==>
  begin
    mshrs[a].busy := true;
    mshrs[a].line := l;
    mshrs[a].gen := g;
    mshrs[a].op := REQ_UPG;
    mshrs[a].converted := false;
    mshrs[a].comp := false;
    mshrs[a].forwarded := false;
    SendRequest(a, l, REQ_UPG);
  end;
end;

-- Fault: the victim reaches the writeback entry one step after it left the
-- array, and snoops in between find it in neither place.
ruleset a: Agent do
  rule "victim enters writeback entry"
    transits[a].valid
  ==>
  begin
    EnterWriteback(a, transits[a].line, transits[a].state, transits[a].current, transits[a].poison);
    ClearTransit(a);
    SendRequest(a, writebacks[a].line, REQ_PUTX);
  end;
end;

-- SNOOPS AT THE L2

ruleset a: Agent; l: Line do
  alias s: snoops[a][l] do
    rule "agent answers snoop"
      s.op != SNP_NONE
    ==>
    var
      state: CacheState;
      inWay: boolean;
      current: boolean;
      poison: boolean;
      forwarded: boolean;
      taken: boolean;
    begin
      inWay := WayHolds(a, l);
      state := StateOf(a, l);
      if state != CS_I then
        if inWay then
          current := ways[a].current;
          poison := ways[a].poison;
        else
          current := writebacks[a].current;
          poison := writebacks[a].poison;
        endif;
      endif;
      if !inWay & WritebackHolds(a, l) then
        cover "putx: FWD_S answered by a writeback entry" s.op = SNP_FWD_S & state != CS_I;
        cover "putx: FWD_X answered by a writeback entry" s.op = SNP_FWD_X & state != CS_I;
        cover "putx: BINV answered by a writeback entry" s.op = SNP_BINV & state != CS_I;
        cover "putx: INV answered by a writeback entry" s.op = SNP_INV & state != CS_I;
        cover "putx: QUERY answered by a writeback entry" s.op = SNP_QUERY;
      endif;
      forwarded := false;
      taken := false;

      switch s.op
      case SNP_FWD_S:
        if (state = CS_M | state = CS_O | state = CS_E) & !(WB_NODATA & !inWay) then
          Forward(a, l, CS_S, current, poison);
          forwarded := true;
          if state = CS_E then
            state := CS_S;
          else
            state := CS_O;
          endif;
        endif;

      case SNP_FWD_X:
        if (state = CS_M | state = CS_O | state = CS_E) & !(WB_NODATA & !inWay) then
          Forward(a, l, CS_M, current, poison);
          forwarded := true;
        endif;
        taken := state != CS_I;
        state := CS_I;

      case SNP_INV:
        assert state != CS_M & state != CS_E "INV reaches an exclusive copy";
        taken := state != CS_I;
        state := CS_I;

      case SNP_BINV:
        if state = CS_M | state = CS_O then
          SendDataIn(a, l, DI_BINV, current, poison);
        endif;
        taken := state != CS_I;
        state := CS_I;

      case SNP_QUERY:
      endswitch;

      if inWay then
        if state = CS_I & ways[a].state != CS_I then
          if UPG_KEPT & MshrOn(a, l) then
            ways[a].state := CS_I;
          else
            TakeFromWay(a);
          endif;
        elsif state != CS_I then
          ways[a].state := state;
        endif;
      elsif WritebackHolds(a, l) then
        writebacks[a].state := state;
        if state = CS_I then
          undefine writebacks[a].current;
          undefine writebacks[a].poison;
        endif;
      endif;

      -- A UPG whose copy was taken completes as a GETX with data.
      if taken & MshrOn(a, l) & mshrs[a].op = REQ_UPG & !UPG_KEPT then
        cover "upg: INV converts a UPG" s.op = SNP_INV;
        cover "upg: FWD_X converts a UPG" s.op = SNP_FWD_X;
        cover "upg: BINV converts a UPG" s.op = SNP_BINV;
        mshrs[a].converted := true;
      endif;

      -- BINV data is the answer, taken when it reaches the home.
      if s.op = SNP_QUERY then
        Answer(a, l, false, StateOf(a, l));
      elsif !(s.op = SNP_BINV & dataIn[a][l].kind = DI_BINV) then
        Answer(a, l, forwarded, CS_I);
      endif;
      undefine s;
      s.op := SNP_NONE;
    end;
  end;
end;

-- COMPLETIONS AT THE L2

ruleset a: Agent; l: Line do
  alias d: dataOut[a][l]; o: responsesOut[a][l]; m: mshrs[a] do

    rule "agent takes DAT out"
      d.valid
    ==>
    begin
      assert MshrOn(a, l) "DAT out without a request";
      if d.failed then
        FailRequests(a);
      elsif UPG_KEPT & m.op = REQ_UPG then
        -- Fault: the DAT is taken as a COMP_UPG on the copy the snoop took.
        Fill(a, CS_M, ways[a].current, ways[a].poison);
      else
        assert m.op != REQ_UPG | m.converted "DAT out for a UPG that kept its line";
        assert d.current | d.poison "fill from memory is stale";
        -- A poisoned DAT holds its pair for the line, unless the forwarded
        -- data is already in, so no late data can come.
        if d.poison & !m.forwarded then
          cover "pair: poisoned DAT holds its pair" true;
          held[a][m.gen][l] := true;
        endif;
        Fill(a, d.grant, d.current, d.poison);
      endif;
      undefine d;
      d.valid := false;
    end;

    rule "agent takes COMP"
      o.kind = RO_COMP
    ==>
    begin
      assert MshrOn(a, l) & !m.comp "COMP without a request";
      cover "fwd: COMP after the forwarded data" m.forwarded;
      cover "fwd: COMP before the forwarded data" !m.forwarded;
      if UPG_KEPT & m.op = REQ_UPG then
        -- Fault: the COMP is taken as a COMP_UPG on the copy the snoop took.
        Fill(a, CS_M, ways[a].current, ways[a].poison);
      else
        assert m.op != REQ_UPG | m.converted "COMP for a UPG that kept its line";
        m.comp := true;
        m.grant := o.grant;
        if m.forwarded then
          assert m.grant = CS_M | m.op = REQ_GETS "forwarded grant differs from COMP";
        endif;
        TryFill(a);
      endif;
      undefine o;
      o.kind := RO_NONE;
    end;

    rule "agent takes COMP_UPG"
      o.kind = RO_COMP_UPG
    ==>
    begin
      assert MshrOn(a, l) & m.op = REQ_UPG & !m.converted "COMP_UPG without a live UPG";
      assert ways[a].state = CS_S | ways[a].state = CS_O "COMP_UPG to a copy already taken";
      Fill(a, CS_M, ways[a].current, ways[a].poison);
      undefine o;
      o.kind := RO_NONE;
    end;

    rule "agent takes WB_GO"
      o.kind = RO_WB_GO
    ==>
    begin
      assert WritebackHolds(a, l) "WB_GO without a writeback";
      assert writebacks[a].state = CS_M | writebacks[a].state = CS_O "WB_GO to an entry without the line";
      cover "wait: miss waits for the PUTX of its line" Head(a, l) < CORE_DEPTH;
      SendDataIn(a, l, DI_WB, writebacks[a].current, writebacks[a].poison);
      ClearWriteback(a);
      undefine o;
      o.kind := RO_NONE;
    end;

    rule "agent takes WB_STALE"
      o.kind = RO_WB_STALE
    ==>
    begin
      assert WritebackHolds(a, l) "WB_STALE without a writeback";
      assert writebacks[a].state = CS_I "WB_STALE to an entry that holds dirty data";
      cover "putx: PUTX answered WB_STALE" true;
      ClearWriteback(a);
      undefine o;
      o.kind := RO_NONE;
    end;

    rule "agent takes WB_ERR"
      o.kind = RO_WB_ERR
    ==>
    begin
      -- The entry keeps its line until reset.
      assert WritebackHolds(a, l) "WB_ERR without a writeback";
      undefine o;
      o.kind := RO_NONE;
    end;

  end;
end;

-- Forwarded data is taken when the MSHR's request matches both id and line.
-- Otherwise it must match a held pair, which it releases.
ruleset a: Agent; l: Line; g: Gen do
  alias f: forwards[a][l][g]; m: mshrs[a] do
    rule "agent takes forwarded data"
      f.valid
    ==>
    begin
      if MshrOn(a, l) & m.gen = g & !m.forwarded & !(m.op = REQ_UPG & !m.converted) then
        assert f.current | f.poison "forwarded data is stale";
        m.forwarded := true;
        m.current := f.current;
        m.poison := f.poison;
        if m.comp then
          assert m.grant = f.grant "forwarded grant differs from COMP";
        endif;
        TryFill(a);
      else
        assert held[a][g][l] "forwarded data that no request or held pair matches";
        cover "late: late forwarded data dropped" true;
        held[a][g][l] := false;
      endif;
      ClearForward(a, l, g);
    end;
  end;
end;

-- The release timer of a held pair runs longer than any late data can take.
ruleset a: Agent; l: Line; g: Gen do
  rule "held pair expires"
    HOLD_EXPIRY & held[a][g][l] & !forwards[a][l][g].valid
    & !(exists b: Agent do
          snoops[b][l].op != SNP_NONE & !isundefined(snoops[b][l].requester)
          & snoops[b][l].requester = a & snoops[b][l].gen = g
        end)
  ==>
  begin
    held[a][g][l] := false;
  end;
end;

-- HOME

ruleset a: Agent; l: Line do
  alias q: requests[a][l] do
    rule "home takes request"
      q.op != REQ_NONE & trackers[l].phase = PH_IDLE
    ==>
    begin
      if failedMask[a] then
        cover "failed: request from an agent in the mask refused" true;
        if q.op = REQ_PUTX then
          Reply(a, l, RO_WB_ERR);
        else
          SendMemoryData(a, l, CS_I, true, true);
        endif;
      else
        Serve(l, q.op, a, q.gen);
      endif;
      undefine q;
      q.op := REQ_NONE;
    end;
  end;

  rule "home takes COMP_ACK"
    acks[a][l]
  ==>
  begin
    if trackers[l].phase = PH_ACK & trackers[l].requester = a then
      Retire(l);
    else
      assert failedMask[a] "COMP_ACK nobody waits for";
    endif;
    acks[a][l] := false;
  end;

  rule "home takes DAT in"
    dataIn[a][l].kind != DI_NONE
  ==>
  begin
    alias d: dataIn[a][l]; t: trackers[l] do
      if d.kind = DI_WB then
        assert t.phase = PH_WB & t.requester = a "writeback data nobody waits for";
        memory[l].current := d.current;
        memory[l].poison := d.poison;
        Retire(l);
      else
        assert t.phase = PH_BINV & Waiting(l, a) "BINV data nobody waits for";
        memory[l].current := d.current;
        memory[l].poison := d.poison;
        SnoopAnswered(l, a);
      endif;
      undefine d;
      d.kind := DI_NONE;
    end;
  end;
end;

-- Filter capacity is left out. The home may evict any idle line with an
-- entry, and may lose the state word of any idle line and recover it.
ruleset l: Line do
  rule "home back-invalidates a line"
    binvLeft > 0 & trackers[l].phase = PH_IDLE & entries[l].state != FS_I
  ==>
  var
    e: Entry;
  begin
    binvLeft := binvLeft - 1;
    e := entries[l];
    ClearEntry(entries[l]);
    alias t: trackers[l] do
      undefine t;
      t.phase := PH_BINV;
      t.ownerLost := false;
      ClearWaiting(l);
      if HasOwner(e) then
        if failedMask[e.owner] then
          t.ownerLost := true;
        endif;
      endif;
      for a: Agent do
        if Lists(e, a) then
          SendSnoop(l, a, SNP_BINV);
        endif;
      end;
      if NobodyWaiting(l) then
        if t.ownerLost then
          memory[l].poison := true;
        endif;
        Retire(l);
      endif;
    end;
  end;

  rule "home recovers a line"
    queryLeft > 0 & trackers[l].phase = PH_IDLE
  ==>
  begin
    queryLeft := queryLeft - 1;
    alias t: trackers[l] do
      undefine t;
      t.phase := PH_QUERY;
      ClearWaiting(l);
      for a: Agent do
        SendSnoop(l, a, SNP_QUERY);
      end;
      if NobodyWaiting(l) then
        Rebuild(l);
      endif;
    end;
  end;

  rule "memory line goes bad"
    poisonLeft > 0 & !memory[l].poison
  ==>
  begin
    poisonLeft := poisonLeft - 1;
    memory[l].poison := true;
  end;

  -- The owner is slow, not stopped. It answers later, and its forwarded data
  -- reaches the requester after the poisoned DAT.
  rule "home times out a forward"
    timeoutsLeft > 0 & trackers[l].phase = PH_SNOOP & !isundefined(trackers[l].forwardedTo)
    & trackers[l].waiting[trackers[l].forwardedTo]
  ==>
  begin
    alias t: trackers[l] do
      timeoutsLeft := timeoutsLeft - 1;
      failedMask[t.forwardedTo] := true;
      t.ownerLost := true;
      memory[l].poison := true;
      SnoopAnswered(l, t.forwardedTo);
    end;
  end;
end;

-- RUN END

function Quiescent(): boolean;
begin
  return opsLeft = 0
    & forall l: Line do
        trackers[l].phase = PH_IDLE
        & forall a: Agent do
            requests[a][l].op = REQ_NONE & snoops[a][l].op = SNP_NONE
            & responsesOut[a][l].kind = RO_NONE & !dataOut[a][l].valid & !acks[a][l]
            & dataIn[a][l].kind = DI_NONE
            & forall g: Gen do !forwards[a][l][g].valid end
          end
      end
    & forall a: Agent do
        failedMask[a]
        | (!cores[a][0].valid & !mshrs[a].busy & !writebacks[a].busy & !transits[a].valid)
      end;
end;

-- Every run starts from reset, so a run that ends with a request still
-- waiting cannot leave its last state and is reported as a deadlock.
rule "finish and restart"
  Quiescent()
==>
begin
  Reset();
end;

-- INVARIANTS

invariant "single writer or multiple readers"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        a != b & !failedMask[a] & !failedMask[b] ->
          ((StateOf(a, l) = CS_M | StateOf(a, l) = CS_E) -> StateOf(b, l) = CS_I)
          & (StateOf(a, l) = CS_O -> (StateOf(b, l) = CS_I | StateOf(b, l) = CS_S))
      end
    end
  end;

invariant "every copy holds the last store"
  forall a: Agent do
    !failedMask[a] ->
      ((!isundefined(ways[a].line) & ways[a].state != CS_I -> ways[a].current | ways[a].poison)
       & (writebacks[a].busy & writebacks[a].state != CS_I
          -> writebacks[a].current | writebacks[a].poison))
  end;

invariant "memory holds the last store unless a dirty copy exists"
  forall l: Line do
    memory[l].current | memory[l].poison
    | (HasOwner(entries[l]) & failedMask[entries[l].owner])
    | exists a: Agent do
        StateOf(a, l) = CS_M | StateOf(a, l) = CS_O | TransitHolds(a, l)
        | (MshrOn(a, l) & mshrs[a].op = REQ_UPG & StateOf(a, l) = CS_S)
        | (MshrOn(a, l) & mshrs[a].forwarded & !mshrs[a].poison)
        | (exists g: Gen do forwards[a][l][g].valid & !forwards[a][l][g].poison end)
        | (dataIn[a][l].kind != DI_NONE & !dataIn[a][l].poison)
      end
  end;

invariant "one request per line"
  forall a: Agent do
    !failedMask[a] ->
      (forall l: Line do
         !(MshrOn(a, l) & (WritebackHolds(a, l) | TransitHolds(a, l)))
       end)
  end;

invariant "reserved way matches the MSHR"
  forall a: Agent do
    mshrs[a].busy -> WayHolds(a, mshrs[a].line)
  end;
