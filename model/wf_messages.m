const
  AGENT_COUNT: 3;
  LINE_COUNT: 2;
  WAY_COUNT: 2;                    -- filter ways of the one set
  LOST_MAX: 2;                     -- saturated lost-line count (15 in the design)
  STATE_ERRORS: true;              -- uncorrectable state-word errors
  TAG_ERRORS: true;                -- tag words that cannot be rebuilt, leaving a LOST way
  PARITY_ERRORS: true;             -- uncorrectable parity-word errors
  DAMAGE_LIMIT: 1;                 -- UNKNOWN and LOST ways at one time
  FAILURE_LIMIT: 1;                -- agents that may stop answering
  READ_LIMIT: 2;                   -- GETS, GETX and UPG outstanding in the system
  REQUEST_LIMIT: 2;                -- all requests outstanding in the system
  RESPONSE_DELAY: false;           -- snoop answers wait in RSP in
  STALE_QUERY_ANSWER: false;       -- fault: a taken copy answers QUERY from its PUTX
  LOST_OUTSIDE_PARITY: false;      -- fault: a LOST way's tag word is rebuilt as an ordinary way
  SOFTWARE_CLEAR: false;           -- fault: software clears a failed agent, which rejoins empty

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Way: scalarset(WAY_COUNT);
  LostCount: 0..LOST_MAX;
  FailureCount: 0..FAILURE_LIMIT;

  CacheState: enum { CS_I, CS_S, CS_E, CS_O, CS_M };
  RequestOp: enum { REQ_NONE, REQ_GETS, REQ_GETX, REQ_UPG, REQ_PUTX, REQ_SCRUB };
  SnoopOp: enum { SNP_NONE, SNP_FWD_S, SNP_FWD_X, SNP_INV, SNP_BINV, SNP_QUERY };
  ResponseIn: enum { RI_NONE, RI_FWDED, RI_NODATA, RI_INV_ACK, RI_BINV_ACK, RI_QUERY, RI_COMP_ACK };
  ResponseOut: enum { RO_NONE, RO_COMP, RO_COMP_UPG, RO_WB_GO, RO_WB_STALE };
  DataInKind: enum { DI_NONE, DI_WB, DI_BINV };
  -- FS_STRAY is a valid way whose tag no modelled line has (lost_parity fault only)
  FilterState: enum { FS_INVALID, FS_S, FS_EM, FS_O, FS_UNKNOWN, FS_LOST, FS_STRAY };
  Phase: enum { PH_IDLE, PH_QUERY, PH_REPLAY, PH_SNOOP, PH_ACK, PH_WB, PH_BINV };

  Entry: record
    state: FilterState;
    tag: Line;
    owner: Agent;
    sharers: array[Agent] of boolean;
  end;

  Copy: record
    state: CacheState;
    current: boolean;              -- holds the last store
    poison: boolean;
    pending: RequestOp;
    requestQueued: boolean;        -- REQ still in the channel
  end;

  Snoop: record
    op: SnoopOp;
    requester: Agent;              -- forwards only
  end;

  ResponseInMessage: record
    kind: ResponseIn;
    state: CacheState;             -- QUERY answer
  end;

  DataInMessage: record
    kind: DataInKind;
    dirty: boolean;                -- data-valid
    current: boolean;              -- holds the last store
    poison: boolean;
  end;

  ResponseOutMessage: record
    kind: ResponseOut;
    grant: CacheState;             -- COMP only
  end;

  DataMessage: record
    valid: boolean;
    grant: CacheState;             -- DAT out only
    current: boolean;              -- holds the last store
    poison: boolean;
  end;

  Memory: record
    current: boolean;              -- holds the last store
    poison: boolean;
  end;

  Tracker: record
    phase: Phase;
    op: RequestOp;
    requester: Agent;
    waiting: array[Agent] of boolean;
    forwardedTo: Agent;
    ownerData: boolean;            -- owner answered FWDED
    ownerLost: boolean;            -- forward or BINV timed out
    grant: CacheState;
    recoveryWay: Way;              -- UNKNOWN way; undefined for a miss in a LOST set
    answers: array[Agent] of CacheState;
    rebuilt: Entry;
  end;

var
  copies: array[Agent] of array[Line] of Copy;
  memory: array[Line] of Memory;
  filter: array[Way] of Entry;
  lostCount: LostCount;                     -- saturating count in the parity word
  trackers: array[Line] of Tracker;
  failed: array[Agent] of boolean;          -- agent has stopped
  failedMask: array[Agent] of boolean;      -- home has timed it out
  snoops: array[Agent] of array[Line] of Snoop;
  responsesIn: array[Agent] of array[Line] of ResponseInMessage;
  dataIn: array[Agent] of array[Line] of DataInMessage;
  responsesOut: array[Agent] of array[Line] of ResponseOutMessage;
  dataOut: array[Agent] of array[Line] of DataMessage;
  forwards: array[Agent] of array[Line] of DataMessage;
  failures: FailureCount;

-- ENTRY HELPERS

procedure ClearEntry(var e: Entry);
begin
  e.state := FS_INVALID;
  undefine e.tag;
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
  if HasOwner(e) then
    return e.owner = a;
  endif;
  return false;
end;

function Lists(e: Entry; a: Agent): boolean;
begin
  if e.state = FS_S | e.state = FS_EM | e.state = FS_O then
    return e.sharers[a] | IsOwner(e, a);
  endif;
  return false;
end;

function NoSharers(e: Entry): boolean;
begin
  return forall a: Agent do !e.sharers[a] end;
end;

procedure MakeOwner(var e: Entry; l: Line; a: Agent);
begin
  ClearEntry(e);
  e.state := FS_EM;
  e.tag := l;
  e.owner := a;
end;

function Tagged(w: Way): boolean;
begin
  return filter[w].state = FS_S | filter[w].state = FS_EM | filter[w].state = FS_O
    | filter[w].state = FS_UNKNOWN;
end;

function Matches(w: Way; l: Line): boolean;
begin
  if Tagged(w) then
    return filter[w].tag = l;
  endif;
  return false;
end;

function Present(l: Line): boolean;
begin
  return exists w: Way do Matches(w, l) end;
end;

function LostPresent(): boolean;
begin
  return exists w: Way do filter[w].state = FS_LOST end;
end;

function LostWays(): 0..WAY_COUNT;
var
  count: 0..WAY_COUNT;
begin
  count := 0;
  for w: Way do
    if filter[w].state = FS_LOST then
      count := count + 1;
    endif;
  end;
  return count;
end;

function Broadcast(): boolean;
begin
  return LostPresent() | lostCount > 0;
end;

function InvalidPresent(): boolean;
begin
  return exists w: Way do filter[w].state = FS_INVALID end;
end;

-- A way is held while a tracker works on its line. LOST ways are never held,
-- because every write of the model is made in one step.
function Eligible(w: Way): boolean;
begin
  if filter[w].state = FS_STRAY then
    return true;
  endif;
  if filter[w].state = FS_S | filter[w].state = FS_EM | filter[w].state = FS_O then
    return trackers[filter[w].tag].phase = PH_IDLE;
  endif;
  return false;
end;

-- Allocation order: an invalid way, then a LOST way, then any eligible
-- victim (the PLRU is left free).
function AllocationChoice(w: Way): boolean;
begin
  if InvalidPresent() then
    return filter[w].state = FS_INVALID;
  endif;
  if LostPresent() then
    return filter[w].state = FS_LOST;
  endif;
  return Eligible(w);
end;

function Allocatable(): boolean;
begin
  return exists w: Way do AllocationChoice(w) end;
end;

function RequestCount(reads: boolean): 0..AGENT_COUNT * LINE_COUNT;
var
  count: 0..AGENT_COUNT * LINE_COUNT;
begin
  count := 0;
  for a: Agent do
    for l: Line do
      if copies[a][l].pending != REQ_NONE & !failed[a]
         & !(reads & copies[a][l].pending = REQ_PUTX) then
        count := count + 1;
      endif;
    end;
  end;
  return count;
end;

function ReadAllowed(): boolean;
begin
  return RequestCount(false) < REQUEST_LIMIT & RequestCount(true) < READ_LIMIT;
end;

-- MESSAGE HELPERS

procedure SendSnoop(a: Agent; l: Line; op: SnoopOp);
begin
  assert snoops[a][l].op = SNP_NONE "second snoop to one agent and line";
  snoops[a][l].op := op;
  undefine snoops[a][l].requester;
end;

procedure Reply(a: Agent; l: Line; kind: ResponseOut);
begin
  assert responsesOut[a][l].kind = RO_NONE "second RSP out to one agent and line";
  responsesOut[a][l].kind := kind;
  undefine responsesOut[a][l].grant;
end;

procedure SendMemoryData(a: Agent; l: Line; grant: CacheState; poison: boolean);
begin
  assert !dataOut[a][l].valid "second DAT out to one agent and line";
  dataOut[a][l].valid := true;
  dataOut[a][l].grant := grant;
  dataOut[a][l].current := memory[l].current;
  dataOut[a][l].poison := memory[l].poison | poison;
end;

procedure SendResponseIn(a: Agent; l: Line; kind: ResponseIn);
begin
  assert responsesIn[a][l].kind = RI_NONE "second RSP in from one agent and line";
  responsesIn[a][l].kind := kind;
  undefine responsesIn[a][l].state;
end;

procedure SendDataIn(a: Agent; l: Line; kind: DataInKind; dirty: boolean);
begin
  assert dataIn[a][l].kind = DI_NONE "second DAT in from one agent and line";
  dataIn[a][l].kind := kind;
  dataIn[a][l].dirty := dirty;
  if dirty then
    dataIn[a][l].current := copies[a][l].current;
    dataIn[a][l].poison := copies[a][l].poison;
  else
    undefine dataIn[a][l].current;
    undefine dataIn[a][l].poison;
  endif;
end;

procedure Forward(a: Agent; l: Line);
var
  requester: Agent;
begin
  requester := snoops[a][l].requester;
  assert !forwards[requester][l].valid "second forward to one requester";
  forwards[requester][l].valid := true;
  forwards[requester][l].current := copies[a][l].current;
  forwards[requester][l].poison := copies[a][l].poison;
  undefine forwards[requester][l].grant;
end;

procedure Invalidate(a: Agent; l: Line);
begin
  copies[a][l].state := CS_I;
  undefine copies[a][l].current;
  copies[a][l].poison := false;
end;

-- TRACKER HELPERS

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

-- Snoops never go to an agent in the failed-agent mask.
procedure SnoopAgent(l: Line; a: Agent; op: SnoopOp);
begin
  if !failedMask[a] then
    SendSnoop(a, l, op);
    trackers[l].waiting[a] := true;
  endif;
end;

-- The requester has stopped and takes nothing, so the completion is lost
-- with it. Dirty data handed to it is gone, so memory is poisoned.
procedure DropCompletion(a: Agent; l: Line);
begin
  if responsesOut[a][l].kind = RO_COMP_UPG
     | (responsesOut[a][l].kind = RO_COMP & responsesOut[a][l].grant = CS_M) then
    memory[l].poison := true;
  endif;
  undefine dataOut[a][l];
  dataOut[a][l].valid := false;
  undefine forwards[a][l];
  forwards[a][l].valid := false;
  undefine responsesOut[a][l];
  responsesOut[a][l].kind := RO_NONE;
  Retire(l);
end;

procedure Complete(l: Line);
var
  requester: Agent;
begin
  alias t: trackers[l] do
    requester := t.requester;
    if !isundefined(t.forwardedTo) & t.ownerData then
      Reply(requester, l, RO_COMP);
      responsesOut[requester][l].grant := t.grant;
    elsif t.op = REQ_UPG then
      Reply(requester, l, RO_COMP_UPG);
    else
      SendMemoryData(requester, l, t.grant, t.ownerLost);
    endif;

    -- No COMP_ACK wait on an agent in the mask
    if failedMask[requester] then
      cover "failed: completion to an agent in the mask starts no wait" true;
      DropCompletion(requester, l);
    else
      undefine t;
      t.phase := PH_ACK;
      t.requester := requester;
    endif;
  end;
end;

-- Victim line leaves the filter in the same write and is snooped by its own tracker.
procedure Evict(w: Way);
var
  victim: Line;
begin
  if filter[w].state = FS_STRAY then
    ClearEntry(filter[w]);
    return;
  endif;
  victim := filter[w].tag;
  assert trackers[victim].phase = PH_IDLE "victim line busy";
  undefine trackers[victim];
  trackers[victim].phase := PH_BINV;
  trackers[victim].ownerLost := false;
  if HasOwner(filter[w]) then
    trackers[victim].forwardedTo := filter[w].owner;
    if failedMask[filter[w].owner] then
      memory[victim].poison := true;
    endif;
  endif;
  ClearWaiting(victim);
  for a: Agent do
    if Lists(filter[w], a) then
      SnoopAgent(victim, a, SNP_BINV);
    endif;
  end;
  if NobodyWaiting(victim) then
    Retire(victim);
  endif;
  ClearEntry(filter[w]);
end;

-- PROTOCOL TABLE

procedure Serve(l: Line; op: RequestOp; r: Agent; current: Entry; w: Way; write: boolean);
var
  next: Entry;
  owner: Agent;
begin
  next := current;
  alias t: trackers[l] do
    undefine t;
    t.op := op;
    t.requester := r;
    t.ownerLost := false;
    ClearWaiting(l);

    switch op
    case REQ_PUTX:
      if IsOwner(current, r) then
        if current.state = FS_EM | NoSharers(current) then
          ClearEntry(next);
        else
          next.state := FS_S;
          undefine next.owner;
        endif;

        -- A PUTX taken before its agent entered the mask gets WB_ERR in place
        -- of WB_GO. The lookup has taken the line from the agent, so memory
        -- is poisoned.
        if failedMask[r] then
          cover "failed: WB_GO to an agent in the mask replaced by WB_ERR" true;
          memory[l].poison := true;
          Retire(l);
        else
          Reply(r, l, RO_WB_GO);
          t.phase := PH_WB;
        endif;
      else
        Reply(r, l, RO_WB_STALE);
        Retire(l);
      endif;

    case REQ_GETS:
      if current.state = FS_INVALID then
        MakeOwner(next, l, r);
        SendMemoryData(r, l, CS_E, false);
        t.phase := PH_ACK;
      elsif current.state = FS_S then
        next.sharers[r] := true;
        SendMemoryData(r, l, CS_S, false);
        t.phase := PH_ACK;
      elsif IsOwner(current, r) then
        if NoSharers(current) then
          MakeOwner(next, l, r);
          SendMemoryData(r, l, CS_E, false);
        else
          next.state := FS_S;
          undefine next.owner;
          next.sharers[r] := true;
          SendMemoryData(r, l, CS_S, false);
        endif;
        t.phase := PH_ACK;
      else
        owner := current.owner;
        next.state := FS_O;
        next.sharers[r] := true;
        t.forwardedTo := owner;
        t.ownerData := false;
        t.grant := CS_S;
        t.phase := PH_SNOOP;
        if failedMask[owner] then
          t.ownerLost := true;
          memory[l].poison := true;
          Complete(l);
        else
          SnoopAgent(l, owner, SNP_FWD_S);
          snoops[owner][l].requester := r;
        endif;
      endif;

    case REQ_GETX, REQ_UPG:
      if op = REQ_UPG & Lists(current, r) then
        for a: Agent do
          if a != r & Lists(current, a) then
            SnoopAgent(l, a, SNP_INV);
          endif;
        end;
      else
        t.op := REQ_GETX;
        if HasOwner(current) & !IsOwner(current, r) then
          owner := current.owner;
          t.forwardedTo := owner;
          t.ownerData := false;
          if failedMask[owner] then
            t.ownerLost := true;
            memory[l].poison := true;
          else
            SnoopAgent(l, owner, SNP_FWD_X);
            snoops[owner][l].requester := r;
          endif;
        endif;
        for a: Agent do
          if a != r & current.sharers[a] then
            SnoopAgent(l, a, SNP_INV);
          endif;
        end;
      endif;
      MakeOwner(next, l, r);
      t.grant := CS_M;
      t.phase := PH_SNOOP;
      if NobodyWaiting(l) then
        Complete(l);
      endif;
    endswitch;
  end;

  if write then
    filter[w] := next;
  endif;
end;

-- A LOST way is taken without a snoop, and the line it stood for joins the
-- count.
procedure TakeWay(w: Way);
begin
  if filter[w].state = FS_LOST then
    cover "lost: LOST way reused" true;
    if lostCount < LOST_MAX then
      lostCount := lostCount + 1;
    endif;
    ClearEntry(filter[w]);
  elsif filter[w].state != FS_INVALID then
    Evict(w);
  endif;
end;

procedure Allocate(l: Line; op: RequestOp; r: Agent; w: Way);
var
  none: Entry;
begin
  ClearEntry(none);
  TakeWay(w);
  Serve(l, op, r, none, w, true);
end;

-- RECOVERY

procedure StartRecovery(l: Line; op: RequestOp);
begin
  alias t: trackers[l] do
    undefine t;
    t.phase := PH_QUERY;
    t.op := op;
    t.ownerLost := false;
    ClearWaiting(l);
    for a: Agent do
      SnoopAgent(l, a, SNP_QUERY);
    end;
  end;
end;

procedure Rebuild(l: Line);
var
  owners: 0..AGENT_COUNT;
begin
  alias t: trackers[l] do
    ClearEntry(t.rebuilt);
    owners := 0;
    for a: Agent do
      if !isundefined(t.answers[a]) then
        switch t.answers[a]
        case CS_M, CS_E:
          owners := owners + 1;
          t.rebuilt.owner := a;
          if t.rebuilt.state != FS_O then
            t.rebuilt.state := FS_EM;
          endif;
        case CS_O:
          owners := owners + 1;
          t.rebuilt.owner := a;
          t.rebuilt.state := FS_O;
        case CS_S:
          t.rebuilt.sharers[a] := true;
        else
        endswitch;
      endif;
    end;
    assert owners <= 1 "QUERY answers name two owners";
    if owners = 0 & !NoSharers(t.rebuilt) then
      t.rebuilt.state := FS_S;
    endif;
    if t.rebuilt.state = FS_EM then
      assert NoSharers(t.rebuilt) "QUERY answers give S beside an exclusive copy";
    endif;
    if owners = 0 & exists a: Agent do failedMask[a] end then
      cover "failed: recovery with a failed agent poisons" true;
      t.ownerLost := true;
    endif;
    if t.rebuilt.state != FS_INVALID then
      t.rebuilt.tag := l;
    endif;
    undefine t.answers;
    t.phase := PH_REPLAY;
  end;
end;

function PutxKeeps(e: Entry; r: Agent): boolean;
begin
  if IsOwner(e, r) then
    return e.state = FS_O & !NoSharers(e);
  endif;
  return e.state != FS_INVALID;
end;

-- A miss with holders goes into a LOST way, or else allocates and takes its
-- line off the count. A PUTX that leaves no entry needs no way.
function ReplayReady(l: Line; w: Way): boolean;
begin
  alias t: trackers[l] do
    if !isundefined(t.recoveryWay) then
      return true;
    endif;
    if t.rebuilt.state = FS_INVALID then
      return t.op = REQ_PUTX | AllocationChoice(w);
    endif;
    if LostPresent() then
      return filter[w].state = FS_LOST;
    endif;
    if t.op = REQ_PUTX & !PutxKeeps(t.rebuilt, t.requester) then
      return true;
    endif;
    return AllocationChoice(w);
  end;
end;

-- SNOOP RESPONSES

procedure TakeSnoopResponse(a: Agent; l: Line);
begin
  alias m: responsesIn[a][l]; t: trackers[l] do
    -- The failed-agent mask stops new snoops only. An answer that its tracker
    -- still waits for is taken, because it may carry the last dirty copy.
    if failedMask[a] & !(t.phase != PH_IDLE & t.waiting[a]) then
      assert m.kind != RI_FWDED "timed-out owner forwarded data";
    else
      assert t.phase != PH_IDLE & t.waiting[a] "snoop response nobody waits for";
      switch m.kind
      case RI_FWDED, RI_NODATA:
        assert t.phase = PH_SNOOP & t.forwardedTo = a "forward response from a non-owner";
        t.ownerData := m.kind = RI_FWDED;
      case RI_INV_ACK:
        assert t.phase = PH_SNOOP "INV ack outside a snoop phase";
      case RI_BINV_ACK:
        assert t.phase = PH_BINV "BINV ack outside a back-invalidation";
      case RI_QUERY:
        assert t.phase = PH_QUERY "QUERY answer outside a recovery";
        t.answers[a] := m.state;
      endswitch;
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
        endswitch;
      endif;
    endif;
    m.kind := RI_NONE;
    undefine m.state;
  end;
end;

-- INITIAL STATE

startstate "reset"
begin
  for l: Line do
    for a: Agent do
      copies[a][l].state := CS_I;
      undefine copies[a][l].current;
      copies[a][l].poison := false;
      copies[a][l].pending := REQ_NONE;
      copies[a][l].requestQueued := false;
      snoops[a][l].op := SNP_NONE;
      undefine snoops[a][l].requester;
      responsesIn[a][l].kind := RI_NONE;
      undefine responsesIn[a][l].state;
      dataIn[a][l].kind := DI_NONE;
      undefine dataIn[a][l].dirty;
      undefine dataIn[a][l].current;
      responsesOut[a][l].kind := RO_NONE;
      undefine responsesOut[a][l].grant;
      undefine dataOut[a][l];
      dataOut[a][l].valid := false;
      undefine forwards[a][l];
      forwards[a][l].valid := false;
    end;
    memory[l].current := true;
    memory[l].poison := false;
    Retire(l);
  end;
  for w: Way do
    ClearEntry(filter[w]);
  end;
  lostCount := 0;
  for a: Agent do
    failed[a] := false;
    failedMask[a] := false;
  end;
  failures := 0;
end;

-- AGENT REQUESTS AND LOCAL ACTIONS

ruleset a: Agent; l: Line do
  alias c: copies[a][l] do

    rule "agent issues GETS"
      !failed[a] & c.pending = REQ_NONE & c.state = CS_I & ReadAllowed()
    ==>
    begin
      c.pending := REQ_GETS;
      c.requestQueued := true;
    end;

    rule "agent issues GETX"
      !failed[a] & c.pending = REQ_NONE & c.state = CS_I & ReadAllowed()
    ==>
    begin
      c.pending := REQ_GETX;
      c.requestQueued := true;
    end;

    rule "agent issues UPG"
      !failed[a] & c.pending = REQ_NONE & (c.state = CS_S | c.state = CS_O) & ReadAllowed()
    ==>
    begin
      c.pending := REQ_UPG;
      c.requestQueued := true;
    end;

    rule "agent issues PUTX"
      !failed[a] & c.pending = REQ_NONE & (c.state = CS_M | c.state = CS_O | c.state = CS_E)
      & RequestCount(false) < REQUEST_LIMIT
    ==>
    begin
      c.pending := REQ_PUTX;
      c.requestQueued := true;
    end;

    rule "agent drops a clean line"
      !failed[a] & c.pending = REQ_NONE & (c.state = CS_S | c.state = CS_E)
    ==>
    begin
      Invalidate(a, l);
    end;

    -- Data is tracked as current or stale. A store makes every other copy of
    -- the line stale, in memory, in flight and in other caches.
    rule "agent stores"
      !failed[a] & c.pending = REQ_NONE & (c.state = CS_M | c.state = CS_E)
      & !(c.state = CS_M & !memory[l].current)
    ==>
    begin
      c.state := CS_M;
      c.current := true;
      c.poison := false;
      memory[l].current := false;
      for b: Agent do
        if b != a & copies[b][l].state != CS_I then
          copies[b][l].current := false;
        endif;
        if dataIn[b][l].kind != DI_NONE & dataIn[b][l].dirty then
          dataIn[b][l].current := false;
        endif;
        if dataOut[b][l].valid then
          dataOut[b][l].current := false;
        endif;
        if forwards[b][l].valid then
          forwards[b][l].current := false;
        endif;
      end;
    end;

  end;
end;

ruleset a: Agent do
  rule "agent stops answering"
    !failed[a] & failures < FAILURE_LIMIT
  ==>
  begin
    failed[a] := true;
    failures := failures + 1;
  end;

  -- Fault: software clears the agent's bit and the agent rejoins with an empty
  -- cache, once nothing is in flight to or from it.
  rule "software clears a failed agent"
    SOFTWARE_CLEAR & failed[a] & failedMask[a]
    & forall l: Line do
        snoops[a][l].op = SNP_NONE & responsesIn[a][l].kind = RI_NONE
        & dataIn[a][l].kind = DI_NONE & responsesOut[a][l].kind = RO_NONE
        & !dataOut[a][l].valid & !forwards[a][l].valid
        & !(trackers[l].phase != PH_IDLE & !isundefined(trackers[l].waiting[a])
            & trackers[l].waiting[a])
        & !(trackers[l].phase != PH_IDLE & !isundefined(trackers[l].requester)
            & trackers[l].requester = a)
      end
  ==>
  begin
    failed[a] := false;
    failedMask[a] := false;
    for l: Line do
      Invalidate(a, l);
      copies[a][l].pending := REQ_NONE;
      copies[a][l].requestQueued := false;
    end;
  end;
end;

-- AGENT SNOOP HANDLING

ruleset a: Agent; l: Line do
  alias c: copies[a][l]; s: snoops[a][l] do

    rule "agent answers snoop"
      !failed[a] & s.op != SNP_NONE
    ==>
    begin
      switch s.op
      case SNP_FWD_S:
        switch c.state
        case CS_M, CS_O:
          Forward(a, l);
          c.state := CS_O;
          SendResponseIn(a, l, RI_FWDED);
        case CS_E:
          Forward(a, l);
          c.state := CS_S;
          SendResponseIn(a, l, RI_FWDED);
        else
          SendResponseIn(a, l, RI_NODATA);
        endswitch;

      case SNP_FWD_X:
        if c.state = CS_M | c.state = CS_O | c.state = CS_E then
          Forward(a, l);
          SendResponseIn(a, l, RI_FWDED);
        else
          SendResponseIn(a, l, RI_NODATA);
        endif;
        Invalidate(a, l);

      case SNP_INV:
        assert c.state != CS_M & c.state != CS_E "INV reaches an exclusive copy";
        Invalidate(a, l);
        SendResponseIn(a, l, RI_INV_ACK);

      case SNP_BINV:
        if c.state = CS_M | c.state = CS_O then
          SendDataIn(a, l, DI_BINV, true);
        else
          SendResponseIn(a, l, RI_BINV_ACK);
        endif;
        Invalidate(a, l);

      case SNP_QUERY:
        SendResponseIn(a, l, RI_QUERY);
        if STALE_QUERY_ANSWER & c.state = CS_I & c.pending = REQ_PUTX then
          responsesIn[a][l].state := CS_M;
        else
          responsesIn[a][l].state := c.state;
        endif;
      endswitch;
      s.op := SNP_NONE;
      undefine s.requester;
      if !RESPONSE_DELAY & responsesIn[a][l].kind != RI_NONE then
        TakeSnoopResponse(a, l);
      endif;
    end;

  end;
end;

-- AGENT COMPLETIONS

ruleset a: Agent; l: Line do
  alias c: copies[a][l]; d: dataOut[a][l]; f: forwards[a][l]; o: responsesOut[a][l] do

    rule "agent takes DAT out"
      !failed[a] & d.valid
    ==>
    begin
      assert c.pending = REQ_GETS | c.pending = REQ_GETX | c.pending = REQ_UPG "DAT out without a read";
      assert !c.requestQueued "DAT out before the request was taken";
      assert d.poison | d.current "grant from memory is stale";
      c.state := d.grant;
      c.current := d.current;
      c.poison := d.poison;
      c.pending := REQ_NONE;
      undefine d;
      d.valid := false;
      SendResponseIn(a, l, RI_COMP_ACK);
    end;

    rule "agent takes COMP and forwarded data"
      !failed[a] & o.kind = RO_COMP & f.valid
    ==>
    begin
      assert c.pending = REQ_GETS | c.pending = REQ_GETX | c.pending = REQ_UPG "COMP without a read";
      assert f.poison | f.current "forwarded data is stale";
      c.state := o.grant;
      c.current := f.current;
      c.poison := f.poison;
      c.pending := REQ_NONE;
      o.kind := RO_NONE;
      undefine o.grant;
      undefine f;
      f.valid := false;
      SendResponseIn(a, l, RI_COMP_ACK);
    end;

    rule "agent takes COMP_UPG"
      !failed[a] & o.kind = RO_COMP_UPG
    ==>
    begin
      assert c.pending = REQ_UPG "COMP_UPG without an upgrade";
      assert c.state = CS_S | c.state = CS_O "COMP_UPG to a copy already taken";
      c.state := CS_M;
      c.pending := REQ_NONE;
      o.kind := RO_NONE;
      SendResponseIn(a, l, RI_COMP_ACK);
    end;

    rule "agent takes WB_GO"
      !failed[a] & o.kind = RO_WB_GO
    ==>
    begin
      assert c.pending = REQ_PUTX "WB_GO without a writeback";
      assert c.state != CS_I "WB_GO to an agent without the line";
      SendDataIn(a, l, DI_WB, c.state = CS_M | c.state = CS_O);
      Invalidate(a, l);
      c.pending := REQ_NONE;
      o.kind := RO_NONE;
    end;

    rule "agent takes WB_STALE"
      !failed[a] & o.kind = RO_WB_STALE
    ==>
    begin
      assert c.pending = REQ_PUTX "WB_STALE without a writeback";
      assert c.state = CS_I | c.state = CS_S "WB_STALE while the agent holds an owned line";
      -- An E line downgraded to S by FWD_S and then rebuilt as a plain sharer
      -- gets WB_STALE. The copy is clean, so it is dropped.
      Invalidate(a, l);
      c.pending := REQ_NONE;
      o.kind := RO_NONE;
    end;

    rule "agent sees unexpected COMP"
      !failed[a] & o.kind = RO_COMP & c.pending != REQ_GETS & c.pending != REQ_GETX & c.pending != REQ_UPG
    ==>
    begin
      error "COMP without a read";
    end;

    rule "agent sees unexpected forward"
      !failed[a] & f.valid & c.pending != REQ_GETS & c.pending != REQ_GETX & c.pending != REQ_UPG
    ==>
    begin
      error "forwarded data without a read";
    end;

  end;
end;

-- HOME LOOKUP

-- The way parameter is the allocation choice and matters only for a miss.
ruleset r: Agent; l: Line; v: Way do
  alias c: copies[r][l] do

    rule "home takes request"
      c.requestQueued & trackers[l].phase = PH_IDLE
      & (Present(l) | Broadcast() | c.pending = REQ_PUTX | AllocationChoice(v))
    ==>
    var
      none: Entry;
    begin
      c.requestQueued := false;
      ClearEntry(none);

      -- The WB_ERR is not kept, because an agent in the mask has stopped and
      -- takes no message.
      if c.pending = REQ_PUTX & failedMask[r] then
        cover "failed: PUTX from an agent in the mask refused" true;
      elsif Present(l) then
        for w: Way do
          if Matches(w, l) then
            if filter[w].state = FS_UNKNOWN then
              StartRecovery(l, c.pending);
              trackers[l].recoveryWay := w;
              trackers[l].requester := r;
            else
              Serve(l, c.pending, r, filter[w], w, true);
            endif;
          endif;
        end;
      elsif Broadcast() then
        StartRecovery(l, c.pending);
        trackers[l].requester := r;
      elsif c.pending = REQ_PUTX then
        Serve(l, REQ_PUTX, r, none, v, false);
      else
        Allocate(l, c.pending, r, v);
      endif;
    end;

  end;
end;

ruleset w: Way do
  rule "scrub finds UNKNOWN way"
    filter[w].state = FS_UNKNOWN & trackers[filter[w].tag].phase = PH_IDLE
  ==>
  begin
    StartRecovery(filter[w].tag, REQ_SCRUB);
    trackers[filter[w].tag].recoveryWay := w;
  end;
end;

ruleset l: Line; v: Way do
  rule "home replays recovered request"
    trackers[l].phase = PH_REPLAY & ReplayReady(l, v)
  ==>
  var
    op: RequestOp;
    r: Agent;
    rebuilt: Entry;
    w: Way;
  begin
    op := trackers[l].op;
    if op != REQ_SCRUB then
      r := trackers[l].requester;
    endif;
    rebuilt := trackers[l].rebuilt;
    if trackers[l].ownerLost then
      memory[l].poison := true;
    endif;
    if !isundefined(trackers[l].recoveryWay) then
      w := trackers[l].recoveryWay;
      assert filter[w].state = FS_UNKNOWN & filter[w].tag = l "UNKNOWN way changed under recovery";
      if op = REQ_SCRUB then
        filter[w] := rebuilt;
        Retire(l);
      else
        Serve(l, op, r, rebuilt, w, true);
      endif;
    elsif rebuilt.state = FS_INVALID then
      if op = REQ_PUTX then
        Serve(l, op, r, rebuilt, v, false);
      else
        Allocate(l, op, r, v);
      endif;
    elsif LostPresent() then
      assert filter[v].state = FS_LOST "holders placed outside a LOST way";
      cover "lost: holders placed in a LOST way" true;
      cover "pair: holders placed in one of two LOST ways" LostWays() = 2;
      Serve(l, op, r, rebuilt, v, true);
    else
      assert lostCount > 0 "holders found in a set with no lost line";
      cover "count: recovered line taken off the count" lostCount < LOST_MAX;
      cover "count: recovered line leaves the count at its maximum" lostCount = LOST_MAX;
      if lostCount < LOST_MAX then
        lostCount := lostCount - 1;
      endif;
      if op = REQ_PUTX & !PutxKeeps(rebuilt, r) then
        Serve(l, op, r, rebuilt, v, false);
      else
        TakeWay(v);
        Serve(l, op, r, rebuilt, v, true);
      endif;
    endif;
  end;
end;

-- HOME RESPONSE COLLECTION

ruleset a: Agent; l: Line do
  alias m: responsesIn[a][l]; t: trackers[l] do

    rule "home takes snoop response"
      RESPONSE_DELAY & m.kind != RI_NONE & m.kind != RI_COMP_ACK
    ==>
    begin
      TakeSnoopResponse(a, l);
    end;

    rule "home takes COMP_ACK"
      m.kind = RI_COMP_ACK
    ==>
    begin
      assert t.phase = PH_ACK & t.requester = a "COMP_ACK nobody waits for";
      Retire(l);
      m.kind := RI_NONE;
    end;

  end;
end;

ruleset a: Agent; l: Line do
  alias d: dataIn[a][l]; t: trackers[l] do

    rule "home takes DAT in"
      d.kind != DI_NONE
    ==>
    begin
      if failedMask[a] & !(t.phase = PH_WB & t.requester = a) & !(t.phase = PH_BINV & t.waiting[a]) then
        -- late data from an agent already timed out
      elsif d.kind = DI_WB then
        assert t.phase = PH_WB & t.requester = a "writeback data nobody waits for";
        if d.dirty then
          memory[l].current := d.current;
          memory[l].poison := d.poison;
        endif;
        Retire(l);
      else
        assert t.phase = PH_BINV & t.waiting[a] "BINV data nobody waits for";
        memory[l].current := d.current;
        memory[l].poison := d.poison;
        t.waiting[a] := false;
        if NobodyWaiting(l) then
          if t.ownerLost then
            memory[l].poison := true;
          endif;
          Retire(l);
        endif;
      endif;
      undefine d;
      d.kind := DI_NONE;
    end;

  end;
end;

-- ERRORS AND TIMEOUTS

-- A new error strikes only while fewer than DAMAGE_LIMIT ways are damaged and
-- no recovery runs, so that errors repeat without a counter in the state.
function DamagedWays(): 0..WAY_COUNT;
var
  count: 0..WAY_COUNT;
begin
  count := 0;
  for w: Way do
    if filter[w].state = FS_UNKNOWN | filter[w].state = FS_LOST then
      count := count + 1;
    endif;
  end;
  return count;
end;

function ErrorAllowed(): boolean;
begin
  return DamagedWays() < DAMAGE_LIMIT
    & (forall l: Line do trackers[l].phase != PH_QUERY & trackers[l].phase != PH_REPLAY end);
end;

ruleset w: Way do

  -- Entries are read only at lookup, so an error on a busy line is taken as
  -- striking just after its tracker retires.
  rule "state word uncorrectable"
    STATE_ERRORS & ErrorAllowed() & (filter[w].state = FS_S | filter[w].state = FS_EM | filter[w].state = FS_O)
    & trackers[filter[w].tag].phase = PH_IDLE
  ==>
  begin
    filter[w].state := FS_UNKNOWN;
    undefine filter[w].owner;
    for a: Agent do
      filter[w].sharers[a] := false;
    end;
  end;

  -- A tag word that the parity word cannot rebuild. A single tag error, and
  -- any error in the tag or state word of a LOST way, changes nothing visible.
  rule "tag word lost"
    TAG_ERRORS & ErrorAllowed() & (filter[w].state = FS_S | filter[w].state = FS_EM | filter[w].state = FS_O)
    & trackers[filter[w].tag].phase = PH_IDLE
  ==>
  begin
    ClearEntry(filter[w]);
    filter[w].state := FS_LOST;
  end;

  -- Fault: with the lost flag outside the parity XOR, a LOST way's tag word is
  -- rebuilt as a valid way holding a tag no line of the model has.
  rule "tag word of a LOST way rebuilt as valid"
    LOST_OUTSIDE_PARITY & filter[w].state = FS_LOST
  ==>
  begin
    filter[w].state := FS_STRAY;
  end;

end;

rule "parity word uncorrectable"
  PARITY_ERRORS & ErrorAllowed() & lostCount < LOST_MAX
==>
begin
  lostCount := LOST_MAX;
end;

ruleset a: Agent; l: Line do
  alias t: trackers[l] do

    rule "home times out a silent agent"
      failed[a] & snoops[a][l].op != SNP_NONE
    ==>
    begin
      assert t.phase != PH_IDLE & t.waiting[a] "snoop outstanding without a tracker";
      failedMask[a] := true;
      t.waiting[a] := false;
      switch snoops[a][l].op
      case SNP_FWD_S, SNP_FWD_X, SNP_QUERY:
        t.ownerLost := true;
      case SNP_BINV:
        if !isundefined(t.forwardedTo) then
          t.ownerLost := t.forwardedTo = a;
        endif;
      endswitch;
      if t.ownerLost then
        memory[l].poison := true;
      endif;
      snoops[a][l].op := SNP_NONE;
      undefine snoops[a][l].requester;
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
        endswitch;
      endif;
    end;

    rule "home times out COMP_ACK"
      failed[a] & t.phase = PH_ACK & t.requester = a
      & (dataOut[a][l].valid | responsesOut[a][l].kind = RO_COMP | responsesOut[a][l].kind = RO_COMP_UPG)
    ==>
    begin
      failedMask[a] := true;
      DropCompletion(a, l);
    end;

    rule "home times out writeback data"
      failed[a] & t.phase = PH_WB & t.requester = a & responsesOut[a][l].kind = RO_WB_GO
    ==>
    begin
      failedMask[a] := true;
      responsesOut[a][l].kind := RO_NONE;
      memory[l].poison := true;
      Retire(l);
    end;

  end;
end;

-- INVARIANTS

invariant "single writer or multiple readers"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        a != b & !failed[a] & !failed[b] ->
          ((copies[a][l].state = CS_M | copies[a][l].state = CS_E) -> copies[b][l].state = CS_I)
          & (copies[a][l].state = CS_O -> (copies[b][l].state = CS_I | copies[b][l].state = CS_S))
      end
    end
  end;

invariant "every copy holds the latest value"
  forall l: Line do
    forall a: Agent do
      !failed[a] & copies[a][l].state != CS_I -> (copies[a][l].poison | copies[a][l].current)
    end
  end;

invariant "memory is current unless a dirty copy exists"
  forall l: Line do
    (memory[l].poison | memory[l].current)
    | (exists a: Agent do
         copies[a][l].state = CS_M | copies[a][l].state = CS_O
         | (copies[a][l].pending = REQ_UPG & copies[a][l].state = CS_S)
         | (forwards[a][l].valid & !forwards[a][l].poison)
         | (dataIn[a][l].kind != DI_NONE & dataIn[a][l].dirty)
       end)
  end;

invariant "every holder is covered"
  forall l: Line do
    forall a: Agent do
      copies[a][l].state != CS_I & !failed[a] ->
        (exists w: Way do Matches(w, l) & (filter[w].state = FS_UNKNOWN | Lists(filter[w], a)) end)
        | (!Present(l) & Broadcast())
        | snoops[a][l].op = SNP_INV | snoops[a][l].op = SNP_FWD_X | snoops[a][l].op = SNP_BINV
        | (trackers[l].phase = PH_WB & trackers[l].requester = a)
    end
  end;

-- A line is lost when a live agent holds it and neither an entry, nor its
-- back-invalidation, nor a snoop or writeback in flight covers that copy.
function Lost(l: Line): boolean;
begin
  return !Present(l) & trackers[l].phase != PH_BINV
    & exists a: Agent do
        !failed[a] & copies[a][l].state != CS_I
        & snoops[a][l].op != SNP_INV & snoops[a][l].op != SNP_FWD_X & snoops[a][l].op != SNP_BINV
        & !(trackers[l].phase = PH_WB & trackers[l].requester = a)
      end;
end;

function LostLines(): 0..LINE_COUNT;
var
  count: 0..LINE_COUNT;
begin
  count := 0;
  for l: Line do
    if Lost(l) then
      count := count + 1;
    endif;
  end;
  return count;
end;

invariant "lost lines fit the LOST ways and the count"
  lostCount = LOST_MAX | LostLines() <= LostWays() + lostCount;

invariant "owner is never a sharer"
  forall w: Way do
    HasOwner(filter[w]) -> !filter[w].sharers[filter[w].owner]
  end;

-- Every handling rule consumes a message or moves a tracker forward, so when
-- agents stop issuing, a state in which one of them is enabled reaches idle.
function WorkRemains(): boolean;
begin
  return exists l: Line do
    trackers[l].phase != PH_IDLE
    | exists a: Agent do
        (!failed[a] & copies[a][l].pending != REQ_NONE)
        | responsesIn[a][l].kind != RI_NONE | dataIn[a][l].kind != DI_NONE
      end
  end;
end;

function CanProgress(): boolean;
begin
  return (exists l: Line do
      (trackers[l].phase = PH_REPLAY & exists v: Way do ReplayReady(l, v) end)
      | exists a: Agent do
          (copies[a][l].requestQueued & trackers[l].phase = PH_IDLE
            & (Present(l) | Broadcast() | copies[a][l].pending = REQ_PUTX | Allocatable()))
          | responsesIn[a][l].kind != RI_NONE | dataIn[a][l].kind != DI_NONE
          | (!failed[a] & (snoops[a][l].op != SNP_NONE | dataOut[a][l].valid
               | responsesOut[a][l].kind = RO_COMP_UPG | responsesOut[a][l].kind = RO_WB_GO
               | responsesOut[a][l].kind = RO_WB_STALE
               | (responsesOut[a][l].kind = RO_COMP & forwards[a][l].valid)))
          | (failed[a] & snoops[a][l].op != SNP_NONE)
          | (failed[a] & trackers[l].phase = PH_ACK & trackers[l].requester = a
             & (dataOut[a][l].valid | responsesOut[a][l].kind = RO_COMP
                | responsesOut[a][l].kind = RO_COMP_UPG))
          | (failed[a] & trackers[l].phase = PH_WB & trackers[l].requester = a
             & responsesOut[a][l].kind = RO_WB_GO)
        end
    end)
    | exists w: Way do
        filter[w].state = FS_UNKNOWN & trackers[filter[w].tag].phase = PH_IDLE
      end;
end;

invariant "outstanding work can always progress"
  WorkRemains() -> CanProgress();
