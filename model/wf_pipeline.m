-- Request pipeline of the home node, cycle by cycle: ingress, hazard CAM,
-- wait queue, tracker pools, completion wait and the four filter stages.

const
  LINES: 4;
  WAYS: 2;
  GENERAL: 2;
  HANDOFF: 1;
  BINVRES: 1;
  CWAIT: 2;
  WAITQ: 2;
  READS: 6;
  PUTXS: 1;
  PERLINE: 2;
  FIFODEPTH: 1;
  RECOVERY: 1;                     -- recovery trackers, for the scrubber
  CONTEXTS: 1;                     -- QUERY contexts
  POSTQ: 1;                        -- posts of UNKNOWN ways to the scrubber
  LOST_MAX: 2;                     -- saturated lost-line count (15 in the design)
  ERRORS: 0;                       -- filter errors per run
  DAMAGED_START: false;            -- every run starts with all ways UNKNOWN and count 1
  CONTEXT_HELD: false;             -- fault: a context is held until its op commits
  NO_RECOVERY_WAKE: false;         -- fault: a recovery retirement wakes no op waiting for a way

  TRACKERS: GENERAL + HANDOFF + BINVRES + RECOVERY;
  NOWAY: WAYS;
  NOTRK: TRACKERS;

type
  line_t: scalarset(LINES);
  way_t: 0..WAYS-1;
  wayopt_t: 0..WAYS;
  trk_t: 0..TRACKERS-1;
  trkopt_t: 0..TRACKERS;
  cw_t: 0..CWAIT-1;
  wq_t: 0..WAITQ-1;
  count_t: 0..PERLINE;
  seq_t: 0..PERLINE-1;

  kind_t: enum { READ, PUTX, BACKINV, SCRUB };

  tstate_t: enum {
    T_FREE,
    T_ISSUE,       -- at the entrance, new
    T_REPLAY,      -- at the entrance, replay
    T_PIPE,        -- in E, D or C
    T_NOWAY,       -- parked, no eligible way
    T_NOBINV,      -- parked, no back-invalidation tracker
    T_RACE,        -- parked behind the BINV of its own line
    T_RESERVED,    -- held as the BINV tracker of a parked op
    T_NOCTX,       -- parked, no recovery context
    T_QUERY,       -- QUERY answers outstanding, context held
    T_BUSY,        -- committed, snoops or memory outstanding
    T_DONE,        -- completion ready this cycle
    T_ACKWAIT,     -- read without a completion-wait entry
    T_ACKED
  };

  cstate_t: enum { C_FREE, C_WAIT, C_ACKED };

  wstate_t: enum { W_INVALID, W_VALID, W_UNKNOWN, W_LOST };

  entry_t: record
    st: wstate_t;
    tag: line_t;
  end;

  row_t: record
    ways: array [way_t] of entry_t;
    lost: 0..LOST_MAX;
  end;

  tracker_t: record
    st: tstate_t;
    kind: kind_t;
    line: line_t;
    seq: seq_t;
    way: wayopt_t;
    race: boolean;
    rsv: trkopt_t;
    recovered: boolean;    -- QUERY answered, holders kept for the replay
    holders: boolean;
    ctx: boolean;
  end;

  cwentry_t: record
    st: cstate_t;
    line: line_t;
    way: wayopt_t;
  end;

  waiter_t: record
    kind: kind_t;
    line: line_t;
    seq: seq_t;
    hold: boolean;
    way: wayopt_t;
  end;

  stage_t: record
    valid: boolean;
    trk: trk_t;
    row: row_t;
    hit: wayopt_t;
  end;

  wrow_t: record
    valid: boolean;
    row: row_t;
  end;

  action_t: enum { A_NONE, A_COMMIT, A_RACE, A_NOWAY, A_NOBINV, A_RECOVER, A_DROP };

var
  ram: row_t;

  rdq: array [0..FIFODEPTH-1] of line_t;
  rdn: 0..FIFODEPTH;
  wbq: array [0..FIFODEPTH-1] of line_t;
  wbn: 0..FIFODEPTH;
  readsLeft: 0..READS;
  putxLeft: 0..PUTXS;

  trk: array [trk_t] of tracker_t;
  cw: array [cw_t] of cwentry_t;
  wq: array [wq_t] of waiter_t;
  wqn: 0..WAITQ;

  sd: stage_t;                       -- D register
  sc: stage_t;                       -- C register
  sw: wrow_t;                        -- W register
  lastw: wrow_t;                     -- row written last cycle

  ctxFree: 0..CONTEXTS;
  pq: array [0..POSTQ-1] of line_t;  -- posted UNKNOWN ways, by line
  pqn: 0..POSTQ;
  errorsLeft: 0..ERRORS;

  -- checker state
  arrived: array [line_t] of count_t;
  committed: array [line_t] of count_t;
  finished: array [line_t] of count_t;
  cached: array [line_t] of boolean;

-- POOLS

function IsGeneral(t: trk_t): boolean;
begin
  return t < GENERAL;
end;

function IsHandoff(t: trk_t): boolean;
begin
  return t >= GENERAL & t < GENERAL + HANDOFF;
end;

function IsBinvPool(t: trk_t): boolean;
begin
  return t >= GENERAL + HANDOFF & t < GENERAL + HANDOFF + BINVRES;
end;

function IsRecovery(t: trk_t): boolean;
begin
  return t >= GENERAL + HANDOFF + BINVRES;
end;

function Holding(t: trk_t): boolean;
begin
  return trk[t].st != T_FREE & trk[t].st != T_RESERVED;
end;

-- HAZARD CAM

function Holders(l: line_t): 0..TRACKERS + CWAIT + WAITQ;
var n: 0..TRACKERS + CWAIT + WAITQ;
begin
  n := 0;
  for t: trk_t do
    if Holding(t) then
      if trk[t].line = l then n := n + 1; endif;
    endif;
  endfor;
  for c: cw_t do
    if cw[c].st != C_FREE then
      if cw[c].line = l then n := n + 1; endif;
    endif;
  endfor;
  for i: wq_t do
    if i < wqn then
      if wq[i].hold & wq[i].line = l then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function WayHeld(w: way_t): boolean;
begin
  for t: trk_t do
    if Holding(t) then
      if trk[t].way = w then return true; endif;
    endif;
  endfor;
  for c: cw_t do
    if cw[c].st != C_FREE then
      if cw[c].way = w then return true; endif;
    endif;
  endfor;
  for i: wq_t do
    if i < wqn then
      if wq[i].hold & wq[i].way = w then return true; endif;
    endif;
  endfor;
  return false;
end;

function BinvOn(l: line_t): boolean;
begin
  for t: trk_t do
    if Holding(t) then
      if trk[t].kind = BACKINV & trk[t].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

-- FILTER ROW

function Tagged(e: entry_t): boolean;
begin
  return e.st = W_VALID | e.st = W_UNKNOWN;
end;

function Lookup(r: row_t; l: line_t): wayopt_t;
begin
  for w: way_t do
    if Tagged(r.ways[w]) then
      if r.ways[w].tag = l then return w; endif;
    endif;
  endfor;
  return NOWAY;
end;

function FirstInvalid(r: row_t): wayopt_t;
begin
  for w: way_t do
    if r.ways[w].st = W_INVALID then return w; endif;
  endfor;
  return NOWAY;
end;

function FirstLost(r: row_t): wayopt_t;
begin
  for w: way_t do
    if r.ways[w].st = W_LOST then return w; endif;
  endfor;
  return NOWAY;
end;

function FreeLost(r: row_t): wayopt_t;
begin
  for w: way_t do
    if r.ways[w].st = W_LOST & !WayHeld(w) then return w; endif;
  endfor;
  return NOWAY;
end;

-- An UNKNOWN way that nobody holds, which the scrubber can recover.
function FreeUnknown(r: row_t): wayopt_t;
begin
  for w: way_t do
    if r.ways[w].st = W_UNKNOWN & !WayHeld(w) then
      if Holders(r.ways[w].tag) = 0 then return w; endif;
    endif;
  endfor;
  return NOWAY;
end;

function Broadcast(r: row_t): boolean;
begin
  return FirstLost(r) != NOWAY | r.lost > 0;
end;

function Copies(r: row_t; l: line_t): 0..WAYS;
var n: 0..WAYS;
begin
  n := 0;
  for w: way_t do
    if Tagged(r.ways[w]) then
      if r.ways[w].tag = l then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- Same-set bypass: W holds the newest whole row, then the row written last
-- cycle, then the row read at E.
function MergedRow(): row_t;
begin
  if sw.valid then return sw.row; endif;
  if lastw.valid then return lastw.row; endif;
  return sc.row;
end;

-- A request that hits an UNKNOWN way, or misses in a set in broadcast mode,
-- needs a QUERY first. So does a scrub of a way that is still UNKNOWN.
function NeedsRecovery(t: trk_t; r: row_t): boolean;
var h: wayopt_t;
begin
  if trk[t].recovered | trk[t].kind = BACKINV then return false; endif;
  h := Lookup(r, trk[t].line);
  if h != NOWAY then return r.ways[h].st = W_UNKNOWN; endif;
  if trk[t].kind = SCRUB then return false; endif;
  return Broadcast(r);
end;

function Eligible(r: row_t; w: way_t): boolean;
begin
  return r.ways[w].st = W_VALID & !WayHeld(w);
end;

function AnyEligible(r: row_t): boolean;
begin
  for w: way_t do
    if Eligible(r, w) then return true; endif;
  endfor;
  return false;
end;

-- The commit stage needs a victim only for a read miss that finds no invalid
-- way, no free LOST way and, with holders found, no LOST way at all.
function NeedsChoice(): boolean;
var r: row_t;
    t: trk_t;
begin
  if !sc.valid then return false; endif;
  t := sc.trk;
  if trk[t].race | trk[t].kind != READ then return false; endif;
  r := MergedRow();
  if Lookup(r, trk[t].line) != NOWAY then return false; endif;
  if NeedsRecovery(t, r) then return false; endif;
  if trk[t].recovered & trk[t].holders & FirstLost(r) != NOWAY then return false; endif;
  return FirstInvalid(r) = NOWAY & FreeLost(r) = NOWAY & AnyEligible(r);
end;

-- PLRU is left free: any eligible way can be the victim.
function ChoiceOk(v: way_t): boolean;
begin
  if NeedsChoice() then
    return Eligible(MergedRow(), v);
  endif;
  return v = 0;
end;

function Quiescent(): boolean;
begin
  if readsLeft != 0 | putxLeft != 0 | rdn != 0 | wbn != 0 | wqn != 0 then
    return false;
  endif;
  if sd.valid | sc.valid | sw.valid | pqn != 0 then return false; endif;
  for t: trk_t do
    if trk[t].st != T_FREE then return false; endif;
  endfor;
  for c: cw_t do
    if cw[c].st != C_FREE then return false; endif;
  endfor;
  return true;
end;

function Admitted(l: line_t): count_t;
var n: count_t;
begin
  n := arrived[l];
  for i := 0 to FIFODEPTH-1 do
    if i < rdn then
      if rdq[i] = l then n := n - 1; endif;
    endif;
  endfor;
  for i := 0 to FIFODEPTH-1 do
    if i < wbn then
      if wbq[i] = l then n := n - 1; endif;
    endif;
  endfor;
  return n;
end;

-- TABLE UPDATES

procedure FreeTracker(t: trk_t);
begin
  assert trk[t].st != T_FREE "tracker freed twice";
  undefine trk[t];
  trk[t].st := T_FREE;
end;

procedure WaitqRemove(i: wq_t);
begin
  for j: wq_t do
    if j >= i & j + 1 < wqn then wq[j] := wq[j + 1]; endif;
  endfor;
  wqn := wqn - 1;
  undefine wq[wqn];
end;

procedure StartOp(t: trk_t; k: kind_t; l: line_t; s: seq_t; w: wayopt_t);
begin
  undefine trk[t];
  trk[t].st := T_ISSUE;
  trk[t].kind := k;
  trk[t].line := l;
  trk[t].seq := s;
  trk[t].way := w;
  trk[t].race := false;
  trk[t].rsv := NOTRK;
  trk[t].recovered := false;
  trk[t].ctx := false;
end;

procedure ReleaseContext(t: trk_t);
begin
  if trk[t].ctx then
    trk[t].ctx := false;
    ctxFree := ctxFree + 1;
  endif;
end;

procedure WaiterTakes(t: trk_t; i: wq_t);
begin
  StartOp(t, wq[i].kind, wq[i].line, wq[i].seq, wq[i].way);
  WaitqRemove(i);
end;

function OldestWaiter(l: line_t): 0..WAITQ;
begin
  for i: wq_t do
    if i < wqn then
      if wq[i].line = l then return i; endif;
    endif;
  endfor;
  return WAITQ;
end;

-- RULES

ruleset l: line_t do
  rule "read arrives"
    readsLeft > 0 & arrived[l] < PERLINE & rdn < FIFODEPTH
  ==>
  begin
    rdq[rdn] := l;
    rdn := rdn + 1;
    readsLeft := readsLeft - 1;
    arrived[l] := arrived[l] + 1;
  endrule;

  rule "putx arrives"
    putxLeft > 0 & arrived[l] < PERLINE & wbn < FIFODEPTH
  ==>
  begin
    wbq[wbn] := l;
    wbn := wbn + 1;
    putxLeft := putxLeft - 1;
    arrived[l] := arrived[l] + 1;
  endrule;
endruleset;

ruleset t: trk_t do
  rule "snoops and memory finish"
    trk[t].st = T_BUSY
  ==>
  begin
    trk[t].st := T_DONE;
  endrule;

  rule "comp_ack to tracker"
    trk[t].st = T_ACKWAIT
  ==>
  begin
    trk[t].st := T_ACKED;
  endrule;
endruleset;

ruleset t: trk_t; found: boolean do
  rule "QUERY answers in"
    trk[t].st = T_QUERY & (!found | cached[trk[t].line])
  ==>
  begin
    trk[t].recovered := true;
    trk[t].holders := found;
    if !found then
      cached[trk[t].line] := false;
    endif;
    trk[t].st := T_REPLAY;
    if !CONTEXT_HELD then
      ReleaseContext(t);
    endif;
  endrule;
endruleset;

-- FILTER ERRORS
-- Errors strike between lookups, on a way that no op holds, while no row is
-- in flight through the stages.
function StagesEmpty(): boolean;
begin
  return !sd.valid & !sc.valid & !sw.valid & !lastw.valid;
end;

ruleset w: way_t do
  rule "state word fails"
    errorsLeft > 0 & StagesEmpty() & ram.ways[w].st = W_VALID & !WayHeld(w)
  ==>
  begin
    ram.ways[w].st := W_UNKNOWN;
    errorsLeft := errorsLeft - 1;
  endrule;

  rule "tag word lost"
    errorsLeft > 0 & StagesEmpty() & ram.ways[w].st = W_VALID & !WayHeld(w)
  ==>
  begin
    ram.ways[w].st := W_LOST;
    undefine ram.ways[w].tag;
    errorsLeft := errorsLeft - 1;
  endrule;
endruleset;

rule "parity word fails"
  errorsLeft > 0 & StagesEmpty() & ram.lost < LOST_MAX
==>
begin
  ram.lost := LOST_MAX;
  errorsLeft := errorsLeft - 1;
endrule;

ruleset c: cw_t do
  rule "comp_ack to completion wait"
    cw[c].st = C_WAIT
  ==>
  begin
    cw[c].st := C_ACKED;
  endrule;
endruleset;

function WaitingForWay(st: array [trk_t] of tstate_t): boolean;
begin
  for t: trk_t do
    if st[t] = T_NOWAY then return true; endif;
  endfor;
  return false;
end;

ruleset vsel: way_t do
  rule "clock"
    !Quiescent() & ChoiceOk(vsel)
  ==>
  var
    preSt: array [trk_t] of tstate_t;
    avail: array [trk_t] of boolean;
    preW: wrow_t;
    preCamHit: boolean;
    ingress: boolean;
    admitted: boolean;
    anyGeneral: boolean;
    row: row_t;
    act: action_t;
    ct: trk_t;
    cl: line_t;
    cway: wayopt_t;
    h: wayopt_t;
    b: trkopt_t;
    nb: trkopt_t;
    victim: line_t;
    hasVictim: boolean;
    anyRetire: boolean;
    i: 0..WAITQ;
    l: line_t;
    w: wayopt_t;
    k: kind_t;
    il: line_t;
    ik: kind_t;
    issued: trkopt_t;
    found: boolean;
    nextD: stage_t;
    nextC: stage_t;
    nextW: wrow_t;
  begin
    -- REGISTERED STATE
    for t: trk_t do
      preSt[t] := trk[t].st;
      avail[t] := trk[t].st = T_FREE;
    endfor;
    preW := sw;

    -- INGRESS CHOICE
    -- One request per cycle, PUTX first; a class whose head cannot move
    -- does not block the other.
    ingress := false;
    anyGeneral := false;
    for t: trk_t do
      if avail[t] & IsGeneral(t) then anyGeneral := true; endif;
    endfor;
    if wbn > 0 then
      preCamHit := Holders(wbq[0]) > 0;
      if (preCamHit & wqn < WAITQ) | (!preCamHit & anyGeneral) then
        ingress := true;
        il := wbq[0];
        ik := PUTX;
      endif;
    endif;
    if !ingress & rdn > 0 then
      preCamHit := Holders(rdq[0]) > 0;
      if (preCamHit & wqn < WAITQ) | (!preCamHit & anyGeneral) then
        ingress := true;
        il := rdq[0];
        ik := READ;
      endif;
    endif;
    act := A_NONE;
    hasVictim := false;
    anyRetire := false;
    undefine victim;
    undefine cway;
    nb := NOTRK;

    -- COMMIT
    if sc.valid then
      ct := sc.trk;
      cl := trk[ct].line;
      k := trk[ct].kind;
      row := MergedRow();
      if trk[ct].race then
        act := A_RACE;
      else
        h := Lookup(row, cl);
        assert h = sc.hit "tag compare at D differs from the merged row";
        if NeedsRecovery(ct, row) then
          act := A_RECOVER;
        elsif k = SCRUB then
          -- Rebuilt into the UNKNOWN way, or the way is invalidated.
          if h = NOWAY then
            act := A_DROP;
          elsif row.ways[h].st != W_UNKNOWN then
            act := A_DROP;
          else
            if trk[ct].holders then
              cover "scrub: scrub rebuilds an UNKNOWN way" true;
              row.ways[h].st := W_VALID;
              cway := h;
            else
              cover "scrub: scrub invalidates an UNKNOWN way" true;
              row.ways[h].st := W_INVALID;
              undefine row.ways[h].tag;
              cway := NOWAY;
            endif;
            act := A_COMMIT;
          endif;
        elsif k = PUTX then
          -- A line that leaves the filter is held with no way, so a stale
          -- way never blocks the victim choice. Holders found on a miss
          -- clear a LOST way or come off the count.
          if h != NOWAY then
            row.ways[h].st := W_INVALID;
            undefine row.ways[h].tag;
          elsif trk[ct].recovered & trk[ct].holders then
            w := FirstLost(row);
            if w != NOWAY then
              row.ways[w].st := W_INVALID;
            else
              assert row.lost > 0 "holders found in a set with no lost line";
              if row.lost < LOST_MAX then row.lost := row.lost - 1; endif;
            endif;
          endif;
          cway := NOWAY;
          act := A_COMMIT;
        elsif h != NOWAY then
          row.ways[h].st := W_VALID;
          cway := h;
          act := A_COMMIT;
        elsif trk[ct].recovered & trk[ct].holders & FirstLost(row) != NOWAY then
          cover "lost: holders placed in a LOST way" true;
          cway := FirstLost(row);
          row.ways[cway].st := W_VALID;
          row.ways[cway].tag := cl;
          act := A_COMMIT;
        elsif FirstInvalid(row) != NOWAY then
          cway := FirstInvalid(row);
          row.ways[cway].st := W_VALID;
          row.ways[cway].tag := cl;
          act := A_COMMIT;
        elsif FreeLost(row) != NOWAY then
          -- Reused without a snoop, and its line joins the count.
          cover "lost: LOST way reused" true;
          cway := FreeLost(row);
          row.ways[cway].st := W_VALID;
          row.ways[cway].tag := cl;
          if row.lost < LOST_MAX then row.lost := row.lost + 1; endif;
          act := A_COMMIT;
        elsif !AnyEligible(row) then
          act := A_NOWAY;
        else
          nb := trk[ct].rsv;
          if nb = NOTRK then
            for t: trk_t do
              if nb = NOTRK & avail[t] & IsBinvPool(t) then nb := t; endif;
            endfor;
            for t: trk_t do
              if nb = NOTRK & avail[t] & IsGeneral(t) then nb := t; endif;
            endfor;
          endif;
          if nb = NOTRK then
            act := A_NOBINV;
          else
            avail[nb] := false;
            victim := row.ways[vsel].tag;
            hasVictim := true;
            cway := vsel;
            row.ways[vsel].tag := cl;
            act := A_COMMIT;
            undefine trk[nb];
            trk[nb].st := T_BUSY;
            trk[nb].kind := BACKINV;
            trk[nb].line := victim;
            trk[nb].way := NOWAY;
            trk[nb].race := false;
            trk[nb].rsv := NOTRK;
            trk[nb].recovered := false;
            trk[nb].ctx := false;
          endif;
        endif;

        -- A recovered miss with holders that allocates takes its line off
        -- the count.
        if act = A_COMMIT & k = READ & h = NOWAY & trk[ct].recovered & trk[ct].holders
           & FirstLost(MergedRow()) = NOWAY then
          assert row.lost > 0 "holders found in a set with no lost line";
          cover "lost: recovered line taken off the count" row.lost < LOST_MAX;
          if row.lost < LOST_MAX then row.lost := row.lost - 1; endif;
        endif;
      endif;

      if act = A_COMMIT then
        assert Holders(cl) = 1 "commit while another holder acts on the line";
        assert Copies(row, cl) <= 1 "line in two ways of the written row";
        if k = SCRUB then
          cached[cl] := trk[ct].holders;
        else
          assert trk[ct].seq = committed[cl] "commit out of arrival order";
          committed[cl] := committed[cl] + 1;
          cached[cl] := k = READ;
        endif;
      endif;
    endif;

    -- INGRESS, HELD LINE
    -- A request queued in the cycle its line is released must be seen by
    -- that release, so it is placed before the hand-off.
    admitted := false;
    if ingress & preCamHit then
      wq[wqn].kind := ik;
      wq[wqn].line := il;
      wq[wqn].seq := Admitted(il);
      wq[wqn].hold := false;
      wq[wqn].way := NOWAY;
      wqn := wqn + 1;
      admitted := true;
    endif;

    -- RETIREMENT AND HAND-OFF
    for t: trk_t do
      if trk[t].st = T_DONE & trk[t].kind = READ then
        found := false;
        for c: cw_t do
          if !found & cw[c].st = C_FREE then
            found := true;
            cw[c].st := C_WAIT;
            cw[c].line := trk[t].line;
            cw[c].way := trk[t].way;
          endif;
        endfor;
        if found then
          FreeTracker(t);
        else
          trk[t].st := T_ACKWAIT;
        endif;
      elsif trk[t].st = T_DONE | trk[t].st = T_ACKED then
        l := trk[t].line;
        w := trk[t].way;
        k := trk[t].kind;
        if !(k = SCRUB & NO_RECOVERY_WAKE) then
          anyRetire := true;
        endif;
        cover "post: recovery retirement wakes an op waiting for a way" k = SCRUB & WaitingForWay(preSt);
        if k = READ | k = PUTX then
          finished[l] := finished[l] + 1;
        elsif k = BACKINV then
          cached[l] := false;
          for u: trk_t do
            if trk[u].st = T_RACE then
              if trk[u].line = l then
                trk[u].st := T_REPLAY;
                trk[u].race := false;
              endif;
            endif;
          endfor;
        endif;
        i := OldestWaiter(l);
        if Holders(l) = 1 & i < WAITQ then
          if IsGeneral(t) then
            wq[i].way := w;
            WaiterTakes(t, i);
          else
            FreeTracker(t);
            wq[i].hold := true;
            wq[i].way := w;
          endif;
        else
          FreeTracker(t);
        endif;
      endif;
    endfor;

    for c: cw_t do
      if cw[c].st = C_ACKED then
        l := cw[c].line;
        w := cw[c].way;
        anyRetire := true;
        finished[l] := finished[l] + 1;
        undefine cw[c];
        cw[c].st := C_FREE;
        i := OldestWaiter(l);
        if Holders(l) = 0 & i < WAITQ then
          wq[i].hold := true;
          wq[i].way := w;
        endif;
      endif;
    endfor;

    if anyRetire then
      for t: trk_t do
        if preSt[t] = T_NOWAY then trk[t].st := T_REPLAY; endif;
      endfor;
    endif;

    -- RECOVERY CONTEXTS
    for t: trk_t do
      if preSt[t] = T_NOCTX & ctxFree > 0 then
        ctxFree := ctxFree - 1;
        trk[t].ctx := true;
        trk[t].st := T_QUERY;
      endif;
    endfor;

    -- TRACKER ALLOCATION
    -- A parked op that needs a BINV tracker reserves a free one before
    -- line-holding waiters and ingress can take it.
    for t: trk_t do
      if preSt[t] = T_NOBINV then
        b := NOTRK;
        for u: trk_t do
          if b = NOTRK & avail[u] & IsBinvPool(u) then b := u; endif;
        endfor;
        for u: trk_t do
          if b = NOTRK & avail[u] & IsGeneral(u) then b := u; endif;
        endfor;
        if b != NOTRK then
          avail[b] := false;
          undefine trk[b];
          trk[b].st := T_RESERVED;
          trk[t].rsv := b;
          trk[t].st := T_REPLAY;
        endif;
      endif;
    endfor;

    i := 0;
    while i < wqn do
      if wq[i].hold then
        b := NOTRK;
        for u: trk_t do
          if b = NOTRK & avail[u] & IsGeneral(u) then b := u; endif;
        endfor;
        for u: trk_t do
          if b = NOTRK & avail[u] & IsHandoff(u) then b := u; endif;
        endfor;
        if b != NOTRK then
          avail[b] := false;
          WaiterTakes(b, i);
        else
          i := i + 1;
        endif;
      else
        i := i + 1;
      endif;
    endwhile;

    -- INGRESS, FREE LINE
    if ingress & !preCamHit then
      for u: trk_t do
        if !admitted & avail[u] & IsGeneral(u) then
          avail[u] := false;
          StartOp(u, ik, il, Admitted(il), NOWAY);
          admitted := true;
        endif;
      endfor;
    endif;

    -- SCRUB START
    -- A post whose line has become held is dropped, because the holder
    -- reads the way itself.
    if pqn > 0 then
      b := NOTRK;
      for u: trk_t do
        if b = NOTRK & avail[u] & IsRecovery(u) then b := u; endif;
      endfor;
      if b != NOTRK then
        l := pq[0];
        for j := 0 to POSTQ-1 do
          if j + 1 < pqn then pq[j] := pq[j + 1]; endif;
        endfor;
        pqn := pqn - 1;
        undefine pq[pqn];
        if Holders(l) = 0 then
          avail[b] := false;
          StartOp(b, SCRUB, l, 0, NOWAY);
          undefine trk[b].seq;
        endif;
      endif;
    endif;

    if admitted then
      if ik = PUTX then
        for j := 0 to FIFODEPTH-1 do
          if j + 1 < wbn then wbq[j] := wbq[j + 1]; endif;
        endfor;
        wbn := wbn - 1;
        undefine wbq[wbn];
      else
        for j := 0 to FIFODEPTH-1 do
          if j + 1 < rdn then rdq[j] := rdq[j + 1]; endif;
        endfor;
        rdn := rdn - 1;
        undefine rdq[rdn];
      endif;
    endif;

    -- ENTRANCE
    -- No issue while W writes the bank, because the RAM has one port.
    issued := NOTRK;
    if !preW.valid then
      for t: trk_t do
        if issued = NOTRK & preSt[t] = T_REPLAY then issued := t; endif;
      endfor;
      for t: trk_t do
        if issued = NOTRK & preSt[t] = T_ISSUE then issued := t; endif;
      endfor;
    endif;

    -- PIPELINE ADVANCE
    undefine nextD;
    nextD.valid := false;
    if issued != NOTRK then
      trk[issued].st := T_PIPE;
      nextD.valid := true;
      nextD.trk := issued;
      nextD.row := ram;
    endif;

    undefine nextC;
    nextC.valid := false;
    if sd.valid then
      nextC.valid := true;
      nextC.trk := sd.trk;
      nextC.row := sd.row;
      nextC.hit := Lookup(sd.row, trk[sd.trk].line);
    endif;

    undefine nextW;
    nextW.valid := false;
    if sc.valid then
      if act = A_COMMIT then
        nextW.valid := true;
        nextW.row := row;
        if trk[ct].kind = SCRUB then
          trk[ct].st := T_DONE;
        else
          trk[ct].st := T_BUSY;
        endif;
        trk[ct].way := cway;
        if trk[ct].rsv != NOTRK & trk[ct].rsv != nb then
          FreeTracker(trk[ct].rsv);
        endif;
        trk[ct].rsv := NOTRK;
        ReleaseContext(ct);
      else
        if trk[ct].rsv != NOTRK then
          FreeTracker(trk[ct].rsv);
          trk[ct].rsv := NOTRK;
        endif;
        trk[ct].race := false;
        switch act
          case A_RACE:
            -- The BINV may already have retired while the op was in D or C.
            if BinvOn(cl) then
              trk[ct].st := T_RACE;
            else
              trk[ct].st := T_REPLAY;
            endif;
          case A_NOWAY:
            -- A holder that retires in the parking cycle wakes the op at
            -- once, or the wake-up is lost.
            if anyRetire then
              trk[ct].st := T_REPLAY;
            else
              trk[ct].st := T_NOWAY;
            endif;
            -- A post that finds the queue full is lost. The op posts again
            -- when a retirement replays it.
            w := FreeUnknown(row);
            cover "post: post finds the queue full" w != NOWAY & pqn = POSTQ;
            if w != NOWAY & pqn < POSTQ then
              pq[pqn] := row.ways[w].tag;
              pqn := pqn + 1;
            endif;
          case A_NOBINV: trk[ct].st := T_NOBINV;
          case A_RECOVER:
            if ctxFree > 0 then
              ctxFree := ctxFree - 1;
              trk[ct].ctx := true;
              trk[ct].st := T_QUERY;
            else
              cover "post: op waits for a context" true;
              trk[ct].st := T_NOCTX;
            endif;
          case A_DROP:
            trk[ct].st := T_DONE;
            trk[ct].way := NOWAY;
        endswitch;
      endif;
    endif;

    -- VICTIM RACE
    -- The match covers the request admitted in this cycle, because the
    -- ingress CAM compare did not yet see the victim's line.
    if hasVictim then
      for t: trk_t do
        if t != ct & Holding(t) then
          if trk[t].line = victim then
          assert trk[t].st != T_NOCTX & trk[t].st != T_QUERY "victim line under recovery";
          switch trk[t].st
            case T_ISSUE, T_REPLAY, T_NOWAY, T_NOBINV:
              if trk[t].rsv != NOTRK then
                FreeTracker(trk[t].rsv);
                trk[t].rsv := NOTRK;
              endif;
              trk[t].st := T_RACE;
            case T_PIPE:
              trk[t].race := true;
          endswitch;
          endif;
        endif;
      endfor;
    endif;

    -- RAM WRITE
    if preW.valid then
      ram := preW.row;
    endif;
    lastw := preW;

    sd := nextD;
    sc := nextC;
    sw := nextW;
  endrule;
endruleset;

procedure Reset();
var n: 0..WAYS;
begin
  for w: way_t do
    ram.ways[w].st := W_INVALID;
    undefine ram.ways[w].tag;
  endfor;
  ram.lost := 0;
  ctxFree := CONTEXTS;
  undefine pq;
  pqn := 0;
  errorsLeft := ERRORS;
  undefine rdq;
  undefine wbq;
  rdn := 0;
  wbn := 0;
  readsLeft := READS;
  putxLeft := PUTXS;
  for t: trk_t do
    undefine trk[t];
    trk[t].st := T_FREE;
  endfor;
  for c: cw_t do
    undefine cw[c];
    cw[c].st := C_FREE;
  endfor;
  undefine wq;
  wqn := 0;
  undefine sd;
  sd.valid := false;
  undefine sc;
  sc.valid := false;
  undefine sw;
  sw.valid := false;
  undefine lastw;
  lastw.valid := false;
  for l: line_t do
    arrived[l] := 0;
    committed[l] := 0;
    finished[l] := 0;
    cached[l] := false;
  endfor;

  -- Lines are symmetric, so the first lines in loop order stand for any.
  if DAMAGED_START then
    n := 0;
    for l: line_t do
      if n < WAYS then
        ram.ways[n].st := W_UNKNOWN;
        ram.ways[n].tag := l;
        cached[l] := true;
        n := n + 1;
      endif;
    endfor;
    ram.lost := 1;
  endif;
end;

-- Every run starts from an empty filter, so the finished state leads back to
-- the start and only a hang is a deadlock.
rule "finish and restart"
  Quiescent()
==>
begin
  for l: line_t do
    assert committed[l] = arrived[l] "request never committed";
    assert finished[l] = arrived[l] "request never completed";
  endfor;
  Reset();
endrule;

startstate
begin
  Reset();
endstartstate;
-- INVARIANTS

invariant "one owner per line"
  forall l: line_t do
    Holders(l) <= 1
    | (Holders(l) = 2 & BinvOn(l)
       & forall t: trk_t do
           (Holding(t) & trk[t].line = l & trk[t].kind != BACKINV)
           -> (trk[t].st = T_RACE | (trk[t].st = T_PIPE & trk[t].race))
         endforall)
  endforall;

invariant "line in at most one way"
  forall l: line_t do Copies(ram, l) <= 1 endforall;

invariant "cached line covered by the filter or its BINV"
  forall l: line_t do
    cached[l] -> (Lookup(ram, l) != NOWAY | BinvOn(l)
                  | (sw.valid & Lookup(sw.row, l) != NOWAY)
                  | (lastw.valid & Lookup(lastw.row, l) != NOWAY)
                  | (sw.valid & Broadcast(sw.row))
                  | (!sw.valid & Broadcast(ram)))
  endforall;

function LostLines(r: row_t): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: line_t do
    if cached[l] & Lookup(r, l) = NOWAY & !BinvOn(l) then n := n + 1; endif;
  endfor;
  return n;
end;

function LostWays(r: row_t): 0..WAYS;
var n: 0..WAYS;
begin
  n := 0;
  for w: way_t do
    if r.ways[w].st = W_LOST then n := n + 1; endif;
  endfor;
  return n;
end;

-- The row in W is the newest.
function LostFits(r: row_t): boolean;
begin
  return r.lost = LOST_MAX | LostLines(r) <= LostWays(r) + r.lost;
end;

invariant "lost lines fit the LOST ways and the count"
  (sw.valid & LostFits(sw.row)) | (!sw.valid & LostFits(ram));

invariant "queued request has a holder ahead"
  forall i: wq_t do
    i < wqn -> (wq[i].hold | Holders(wq[i].line) > 0)
  endforall;
