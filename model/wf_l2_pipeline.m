const
  LINES: 2;
  WAYS: 1;
  MSHRS: 2;
  WBS: 1;
  SLOTS: 2;                        -- core request table
  SNPQ: 2;                         -- snoop queue
  DEPTH: 4;                        -- data ops queued in the bank
  FBOPS: 2;                        -- fill-buffer ops queued
  CORE_OPS: 3;                     -- core requests per run
  REMOTE_OPS: 2;                   -- requests and stores of the other agent per run
  BINV_LIMIT: 1;                   -- back-invalidations per run
  NO_WB_BYPASS: false;             -- fault: a victim move is not carried to the op one stage behind
  NO_MSHR_BYPASS: false;           -- fault: a new MSHR is not carried to the op one stage behind
  NO_WAY_BYPASS: false;            -- fault: a newly reserved way is not carried to the op one stage behind
  WALK_WAKE_ONLY: false;           -- fault: a request parked on an MSHR wakes only by its walk
  VICTIM_FIRST: false;             -- fault: a victim copy passes older data ops of its way
  RESERVED_INVALID: false;         -- fault: a reserved way counts as invalid for the victim choice
  EARLY_FILL_DONE: false;          -- fault: fill_done before the walk's fill-buffer ops are done
  STALE_EARLY: false;              -- fault: WB_STALE frees an entry whose victim copy is under way

  STORE_MAX: CORE_OPS + REMOTE_OPS;
  NOWAY: WAYS;
  NOMSHR: MSHRS;
  NOWB: WBS;
  NOSLOT: SLOTS;

type
  line_t: scalarset(LINES);
  way_t: 0..WAYS - 1;
  wayopt_t: 0..WAYS;
  mshr_t: 0..MSHRS - 1;
  mshropt_t: 0..MSHRS;
  wb_t: 0..WBS - 1;
  wbopt_t: 0..WBS;
  slot_t: 0..SLOTS - 1;
  slotopt_t: 0..SLOTS;
  sq_t: 0..SNPQ - 1;
  sqopt_t: 0..SNPQ;
  val_t: 0..STORE_MAX;

  cstate_t: enum { ST_I, ST_S, ST_E, ST_O, ST_M };
  coreop_t: enum { OP_LOAD, OP_STORE };
  snoop_t: enum { SN_FWD_S, SN_FWD_X, SN_INV, SN_BINV };
  answer_t: enum { AN_FWDED, AN_NODATA, AN_ACK, AN_BINV_DATA };
  kind_t: enum { K_FILL, K_SNOOP, K_CORE };
  reqop_t: enum { RQ_NONE, RQ_GETS, RQ_GETX, RQ_UPG, RQ_PUTX };

  cst_t: enum { C_FREE, C_WAIT, C_PIPE, C_PMSHR, C_PWB, C_PRES, C_LEFT, C_DATA };
  qst_t: enum { Q_FREE, Q_WAIT, Q_PIPE };
  mst_t: enum { M_FREE, M_SENT, M_READY, M_WALKED, M_FILL, M_INSTALL, M_ACK, M_DONE };
  wrsp_t: enum { WR_NONE, WR_GO, WR_STALE };
  dkind_t: enum { D_LOAD, D_STORE, D_FWD, D_BINV, D_VICTIM, D_FILL };
  compkind_t: enum { CK_NONE, CK_COMP, CK_COMP_UPG };

  owner_t: enum { OWN_NONE, OWN_L2, OWN_REMOTE };
  phase_t: enum { P_IDLE, P_L2ACK, P_L2WB, P_SNOOP, P_BINV };

  entry_t: record
    st: cstate_t;
    tag: line_t;
  end;

  row_t: array [way_t] of entry_t;

  stage_t: record
    valid: boolean;
    kind: kind_t;
    m: mshr_t;
    q: sq_t;
    c: slot_t;
    line: line_t;
    row: row_t;
    mshrHit: mshropt_t;
    wbHit: wbopt_t;
    resv: array [way_t] of boolean;  -- ways reserved at T1, with the bypass
  end;

  core_t: record
    st: cst_t;
    seq: slot_t;                   -- 0 is the oldest
    line: line_t;
    op: coreop_t;
    m: mshr_t;
    w: wb_t;
  end;

  snpslot_t: record
    st: qst_t;
    seq: sq_t;
    op: snoop_t;
    line: line_t;
  end;

  mshr_entry_t: record
    st: mst_t;
    line: line_t;
    way: way_t;
    op: reqop_t;
    conv: boolean;
    dat: boolean;
    comp: boolean;
    upg: boolean;                  -- COMP_UPG taken
    fwd: boolean;
    grant: cstate_t;
    fb: val_t;                     -- fill buffer
    stored: boolean;
    fbops: 0..FBOPS;
    fbFree: boolean;
  end;

  wb_entry_t: record
    busy: boolean;
    line: line_t;
    st: cstate_t;
    copyBusy: boolean;
    data: val_t;
    rsp: wrsp_t;
  end;

  -- The line and the expected value are checker fields.
  dop_t: record
    kind: dkind_t;
    way: way_t;
    w: wbopt_t;                    -- from_wb for FWD and BINV, target for VICTIM
    m: mshr_t;
    c: slot_t;
    line: line_t;
    expect: val_t;
  end;

  fbop_t: record
    op: coreop_t;
    m: mshr_t;
    c: slot_t;
    expect: val_t;
  end;

  dir_t: record
    owner: owner_t;
    l2: boolean;                   -- L2 listed as sharer
    remote: boolean;               -- other agent listed as sharer
  end;

  tracker_t: record
    ph: phase_t;
    op: reqop_t;                   -- other agent's request
    waitData: boolean;
  end;

  remote_t: record
    st: cstate_t;
    val: val_t;
  end;

  request_t: record
    op: reqop_t;
    m: mshr_t;
    w: wb_t;
  end;

  datmsg_t: record
    valid: boolean;
    grant: cstate_t;
    val: val_t;
  end;

  compmsg_t: record
    kind: compkind_t;
    grant: cstate_t;
  end;

  fwdmsg_t: record
    valid: boolean;
    val: val_t;
  end;

var
  ram: row_t;
  data: array [way_t] of val_t;
  s1: stage_t;                     -- T1 register
  s2: stage_t;                     -- T2 register

  cores: array [slot_t] of core_t;
  snps: array [sq_t] of snpslot_t;
  mshrs: array [mshr_t] of mshr_entry_t;
  wbs: array [wb_t] of wb_entry_t;
  bank: array [0..DEPTH - 1] of dop_t;
  bankN: 0..DEPTH;
  fbq: array [0..FBOPS - 1] of fbop_t;
  fbqN: 0..FBOPS;

  dir: array [line_t] of dir_t;
  trk: array [line_t] of tracker_t;
  remote: array [line_t] of remote_t;
  memory: array [line_t] of val_t;
  requests: array [line_t] of request_t;
  datMsg: array [mshr_t] of datmsg_t;
  compMsg: array [mshr_t] of compmsg_t;
  fwdMsg: array [mshr_t] of fwdmsg_t;

  coreLeft: 0..CORE_OPS;
  remoteLeft: 0..REMOTE_OPS;
  binvLeft: 0..BINV_LIMIT;
  stores: array [line_t] of val_t;  -- stores made to the line, in coherence order

-- ROW AND TABLE HELPERS

function Lookup(r: row_t; l: line_t): wayopt_t;
begin
  for w: way_t do
    if r[w].st != ST_I then
      if r[w].tag = l then return w; endif;
    endif;
  endfor;
  return NOWAY;
end;

function MshrOn(l: line_t): mshropt_t;
begin
  for m: mshr_t do
    if mshrs[m].st != M_FREE then
      if mshrs[m].line = l then return m; endif;
    endif;
  endfor;
  return NOMSHR;
end;

function WbOn(l: line_t): wbopt_t;
begin
  for w: wb_t do
    if wbs[w].busy then
      if wbs[w].line = l then return w; endif;
    endif;
  endfor;
  return NOWB;
end;

function Reserved(w: way_t): boolean;
begin
  for m: mshr_t do
    if mshrs[m].st != M_FREE then
      if mshrs[m].way = w then return true; endif;
    endif;
  endfor;
  return false;
end;

function FreeMshr(): mshropt_t;
begin
  for m: mshr_t do
    if mshrs[m].st = M_FREE then return m; endif;
  endfor;
  return NOMSHR;
end;

function FreeWb(): wbopt_t;
begin
  for w: wb_t do
    if !wbs[w].busy then return w; endif;
  endfor;
  return NOWB;
end;

-- A way counts as reserved at T2 when T1 or the bypass saw it reserved and
-- its MSHR still holds it.
function Held(w: way_t): boolean;
begin
  return s2.resv[w] & Reserved(w);
end;

-- Victim choice: an invalid way that no MSHR reserves, else any way that no
-- MSHR reserves (the PLRU is left free).
function FirstInvalid(r: row_t): wayopt_t;
begin
  for w: way_t do
    if r[w].st = ST_I & (RESERVED_INVALID | !Held(w)) then return w; endif;
  endfor;
  return NOWAY;
end;

function Eligible(r: row_t; w: way_t): boolean;
begin
  return r[w].st != ST_I & !Held(w);
end;

-- A core op at T2 that misses and finds no invalid way needs the choice.
function NeedsChoice(): boolean;
var r: row_t;
begin
  if !s2.valid then return false; endif;
  if s2.kind != K_CORE then return false; endif;
  r := s2.row;
  if Lookup(r, s2.line) != NOWAY then return false; endif;
  return FirstInvalid(r) = NOWAY;
end;

function ChoiceOk(v: way_t): boolean;
begin
  if NeedsChoice() then
    if exists w: way_t do Eligible(s2.row, w) endexists then
      return Eligible(s2.row, v);
    endif;
  endif;
  return v = 0;
end;

function SlotCount(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for c: slot_t do
    if cores[c].st != C_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function SnoopCount(): 0..SNPQ;
var n: 0..SNPQ;
begin
  n := 0;
  for q: sq_t do
    if snps[q].st != Q_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

-- The chain: a request issues only when no older request to its line is in
-- the table.
function Oldest(c: slot_t): boolean;
begin
  for d: slot_t do
    if d != c & cores[d].st != C_FREE then
      if cores[d].line = cores[c].line & cores[d].seq < cores[c].seq then return false; endif;
    endif;
  endfor;
  return true;
end;

procedure FreeSlot(c: slot_t);
begin
  for d: slot_t do
    if cores[d].st != C_FREE then
      if cores[d].seq > cores[c].seq then cores[d].seq := cores[d].seq - 1; endif;
    endif;
  endfor;
  undefine cores[c];
  cores[c].st := C_FREE;
end;

procedure FreeSnoop(q: sq_t);
begin
  for p: sq_t do
    if snps[p].st != Q_FREE then
      if snps[p].seq > snps[q].seq then snps[p].seq := snps[p].seq - 1; endif;
    endif;
  endfor;
  undefine snps[q];
  snps[q].st := Q_FREE;
end;

procedure PushSnoop(l: line_t; op: snoop_t);
var done: boolean;
begin
  done := false;
  for q: sq_t do
    if !done & snps[q].st = Q_FREE then
      snps[q].seq := SnoopCount();
      snps[q].st := Q_WAIT;
      snps[q].op := op;
      snps[q].line := l;
      done := true;
    endif;
  endfor;
  assert done "snoop without a credit";
end;

procedure PushData(d: dop_t);
begin
  assert bankN < DEPTH "bank queue overflow";
  bank[bankN] := d;
  bankN := bankN + 1;
end;

procedure PopData(i: 0..DEPTH - 1);
begin
  for j := 0 to DEPTH - 2 do
    if j >= i & j + 1 < bankN then bank[j] := bank[j + 1]; endif;
  endfor;
  bankN := bankN - 1;
  undefine bank[bankN];
end;

procedure PushFbop(op: coreop_t; m: mshr_t; c: slot_t; expect: val_t);
begin
  assert fbqN < FBOPS "fill-buffer queue overflow";
  fbq[fbqN].op := op;
  fbq[fbqN].m := m;
  fbq[fbqN].c := c;
  fbq[fbqN].expect := expect;
  fbqN := fbqN + 1;
  mshrs[m].fbops := mshrs[m].fbops + 1;
end;

-- Ops in T1, each of which may queue one data op at T2.
function InFlight(): 0..1;
begin
  if s1.valid then return 1; endif;
  return 0;
end;

function NewDop(k: dkind_t; w: way_t; l: line_t): dop_t;
var d: dop_t;
begin
  undefine d;
  d.kind := k;
  d.way := w;
  d.w := NOWB;
  d.line := l;
  d.expect := stores[l];
  return d;
end;

-- One request per line, PUTX included.
procedure SendRequest(l: line_t; op: reqop_t);
begin
  assert requests[l].op = RQ_NONE "second request for one line";
  requests[l].op := op;
end;

-- HOME

procedure Store(l: line_t);
begin
  assert stores[l] < STORE_MAX "store count overflow";
  stores[l] := stores[l] + 1;
end;

-- The other agent is served from memory only when memory is current.
procedure RemoteFromMemory(l: line_t; st: cstate_t);
begin
  assert memory[l] = stores[l] "memory is stale";
  remote[l].st := st;
  remote[l].val := memory[l];
end;

procedure Idle(l: line_t);
begin
  undefine trk[l];
  trk[l].ph := P_IDLE;
end;

-- A snoop answer reaches the home in the cycle the snoop decides.
procedure Answer(l: line_t; a: answer_t);
begin
  alias t: trk[l] do
    assert t.ph = P_SNOOP | t.ph = P_BINV "snoop answer nobody waits for";
    switch a
    case AN_FWDED, AN_BINV_DATA:
      t.waitData := true;
    case AN_NODATA, AN_ACK:
      if t.ph = P_SNOOP then
        if t.op = RQ_UPG then
          assert remote[l].val = stores[l] "upgraded copy is stale";
          remote[l].st := ST_M;
        elsif t.op = RQ_GETS then
          RemoteFromMemory(l, ST_S);
        else
          RemoteFromMemory(l, ST_M);
        endif;
      endif;
      Idle(l);
    endswitch;
  end;
end;

procedure SendDat(m: mshr_t; l: line_t; grant: cstate_t);
begin
  assert memory[l] = stores[l] "memory is stale";
  assert !datMsg[m].valid "second DAT";
  datMsg[m].valid := true;
  datMsg[m].grant := grant;
  datMsg[m].val := memory[l];
end;

procedure SendComp(m: mshr_t; l: line_t; grant: cstate_t);
begin
  assert remote[l].val = stores[l] "forwarded data is stale";
  compMsg[m].kind := CK_COMP;
  compMsg[m].grant := grant;
  fwdMsg[m].valid := true;
  fwdMsg[m].val := remote[l].val;
end;

-- INITIAL STATE

procedure Reset();
begin
  for w: way_t do
    ram[w].st := ST_I;
    undefine ram[w].tag;
    undefine data[w];
  endfor;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  for c: slot_t do
    undefine cores[c];
    cores[c].st := C_FREE;
  endfor;
  for q: sq_t do
    undefine snps[q];
    snps[q].st := Q_FREE;
  endfor;
  for m: mshr_t do
    undefine mshrs[m];
    mshrs[m].st := M_FREE;
    undefine datMsg[m];
    datMsg[m].valid := false;
    undefine compMsg[m];
    compMsg[m].kind := CK_NONE;
    undefine fwdMsg[m];
    fwdMsg[m].valid := false;
  endfor;
  for w: wb_t do
    undefine wbs[w];
    wbs[w].busy := false;
  endfor;
  undefine bank;
  bankN := 0;
  undefine fbq;
  fbqN := 0;
  for l: line_t do
    dir[l].owner := OWN_NONE;
    dir[l].l2 := false;
    dir[l].remote := false;
    Idle(l);
    remote[l].st := ST_I;
    undefine remote[l].val;
    memory[l] := 0;
    undefine requests[l];
    requests[l].op := RQ_NONE;
    stores[l] := 0;
  endfor;
  coreLeft := CORE_OPS;
  remoteLeft := REMOTE_OPS;
  binvLeft := BINV_LIMIT;
end;

startstate
begin
  Reset();
endstartstate;

-- CORE AND OTHER AGENT

ruleset l: line_t; op: coreop_t do
  rule "core sends request"
    coreLeft > 0 & SlotCount() < SLOTS
  ==>
  var done: boolean;
  begin
    done := false;
    for c: slot_t do
      if !done & cores[c].st = C_FREE then
        cores[c].seq := SlotCount();
        cores[c].st := C_WAIT;
        cores[c].line := l;
        cores[c].op := op;
        done := true;
      endif;
    endfor;
    coreLeft := coreLeft - 1;
  endrule;
endruleset;

-- The other agent is one cache served by the home at once. It reaches the
-- L2 only through snoops and forwarded data.
ruleset l: line_t; op: reqop_t do
  rule "other agent sends request"
    remoteLeft > 0 & trk[l].ph = P_IDLE & SnoopCount() < SNPQ
    & ((op = RQ_GETS & remote[l].st = ST_I)
       | (op = RQ_GETX & (remote[l].st = ST_I | remote[l].st = ST_S))
       | (op = RQ_UPG & remote[l].st = ST_S))
  ==>
  begin
    remoteLeft := remoteLeft - 1;
    trk[l].op := op;
    if op = RQ_UPG then
      -- An exact sharer upgrades, and an O owner drops its copy.
      assert dir[l].remote | dir[l].owner = OWN_REMOTE "UPG from a sharer the home does not list";
      if dir[l].owner = OWN_L2 | dir[l].l2 then
        trk[l].ph := P_SNOOP;
        trk[l].waitData := false;
        PushSnoop(l, SN_INV);
      else
        remote[l].st := ST_M;
      endif;
      dir[l].owner := OWN_REMOTE;
      dir[l].l2 := false;
      dir[l].remote := false;
    elsif dir[l].owner = OWN_L2 then
      trk[l].ph := P_SNOOP;
      trk[l].waitData := false;
      if op = RQ_GETS then
        PushSnoop(l, SN_FWD_S);
        dir[l].remote := true;
      else
        PushSnoop(l, SN_FWD_X);
        dir[l].owner := OWN_REMOTE;
        dir[l].l2 := false;
        dir[l].remote := false;
      endif;
    elsif op = RQ_GETX & dir[l].l2 then
      trk[l].ph := P_SNOOP;
      trk[l].waitData := false;
      PushSnoop(l, SN_INV);
      dir[l].owner := OWN_REMOTE;
      dir[l].l2 := false;
      dir[l].remote := false;
    elsif op = RQ_GETS then
      if dir[l].owner = OWN_NONE & !dir[l].l2 then
        RemoteFromMemory(l, ST_E);
        dir[l].owner := OWN_REMOTE;
      else
        RemoteFromMemory(l, ST_S);
        dir[l].remote := true;
      endif;
    else
      RemoteFromMemory(l, ST_M);
      dir[l].owner := OWN_REMOTE;
      dir[l].l2 := false;
      dir[l].remote := false;
    endif;
  endrule;
endruleset;

ruleset l: line_t do
  rule "other agent stores"
    remoteLeft > 0 & (remote[l].st = ST_E | remote[l].st = ST_M)
  ==>
  begin
    remoteLeft := remoteLeft - 1;
    Store(l);
    remote[l].st := ST_M;
    remote[l].val := stores[l];
  endrule;

  rule "home back-invalidates a line"
    binvLeft > 0 & trk[l].ph = P_IDLE & SnoopCount() < SNPQ
    & (dir[l].owner != OWN_NONE | dir[l].l2 | dir[l].remote)
  ==>
  begin
    binvLeft := binvLeft - 1;
    if remote[l].st = ST_M | remote[l].st = ST_O then
      memory[l] := remote[l].val;
    endif;
    remote[l].st := ST_I;
    undefine remote[l].val;
    if dir[l].owner = OWN_L2 | dir[l].l2 then
      trk[l].ph := P_BINV;
      trk[l].waitData := false;
      PushSnoop(l, SN_BINV);
    endif;
    dir[l].owner := OWN_NONE;
    dir[l].l2 := false;
    dir[l].remote := false;
  endrule;

  -- The other agent answers the home's snoops at once.
  rule "home takes L2 request"
    requests[l].op != RQ_NONE & trk[l].ph = P_IDLE
  ==>
  var m: mshr_t;
  begin
    alias q: requests[l]; d: dir[l] do
      if q.op = RQ_PUTX then
        if d.owner = OWN_L2 then
          wbs[q.w].rsp := WR_GO;
          d.owner := OWN_NONE;
          trk[l].ph := P_L2WB;
        else
          cover "putx: PUTX answered WB_STALE" true;
          wbs[q.w].rsp := WR_STALE;
        endif;
      else
        m := q.m;
        if q.op = RQ_UPG & (d.l2 | d.owner = OWN_L2) then
          remote[l].st := ST_I;
          undefine remote[l].val;
          compMsg[m].kind := CK_COMP_UPG;
          undefine compMsg[m].grant;
          d.owner := OWN_L2;
          d.l2 := false;
          d.remote := false;
        elsif q.op = RQ_GETS then
          if d.owner = OWN_REMOTE then
            if remote[l].st = ST_E | remote[l].st = ST_M | remote[l].st = ST_O then
              SendComp(m, l, ST_S);
              if remote[l].st = ST_E then
                remote[l].st := ST_S;
              else
                remote[l].st := ST_O;
              endif;
            else
              SendDat(m, l, ST_S);
            endif;
            d.l2 := true;
          elsif d.remote then
            SendDat(m, l, ST_S);
            d.owner := OWN_NONE;
            d.l2 := true;
          else
            SendDat(m, l, ST_E);
            d.owner := OWN_L2;
          endif;
        else
          if d.owner = OWN_REMOTE & (remote[l].st = ST_E | remote[l].st = ST_M | remote[l].st = ST_O) then
            SendComp(m, l, ST_M);
          else
            SendDat(m, l, ST_M);
          endif;
          remote[l].st := ST_I;
          undefine remote[l].val;
          d.owner := OWN_L2;
          d.l2 := false;
          d.remote := false;
        endif;
        trk[l].ph := P_L2ACK;
      endif;
      undefine q;
      q.op := RQ_NONE;
    end;
  endrule;
endruleset;

-- MSHR INPUTS

ruleset m: mshr_t do
  alias e: mshrs[m] do
    rule "MSHR takes DAT"
      datMsg[m].valid
    ==>
    begin
      assert e.st = M_SENT & !e.dat "DAT without a request";
      assert e.op != RQ_UPG | e.conv "DAT for a UPG that kept its line";
      e.dat := true;
      e.grant := datMsg[m].grant;
      e.fb := datMsg[m].val;
      undefine datMsg[m];
      datMsg[m].valid := false;
    endrule;

    rule "MSHR takes COMP"
      compMsg[m].kind = CK_COMP
    ==>
    begin
      assert e.st = M_SENT & !e.comp "COMP without a request";
      assert e.op != RQ_UPG | e.conv "COMP for a UPG that kept its line";
      cover "fwd: COMP after the forwarded data" e.fwd;
      cover "fwd: COMP before the forwarded data" !e.fwd;
      e.comp := true;
      e.grant := compMsg[m].grant;
      undefine compMsg[m];
      compMsg[m].kind := CK_NONE;
    endrule;

    rule "MSHR takes COMP_UPG"
      compMsg[m].kind = CK_COMP_UPG
    ==>
    begin
      assert e.st = M_SENT & e.op = RQ_UPG & !e.conv "COMP_UPG for a UPG that lost its line";
      e.upg := true;
      e.grant := ST_M;
      undefine compMsg[m];
      compMsg[m].kind := CK_NONE;
    endrule;

    rule "MSHR takes forwarded data"
      fwdMsg[m].valid
    ==>
    begin
      assert e.st = M_SENT & !e.fwd "forwarded data without a request";
      e.fwd := true;
      e.fb := fwdMsg[m].val;
      undefine fwdMsg[m];
      fwdMsg[m].valid := false;
    endrule;
  end;
endruleset;

-- DATA PATH

function DataIs(w: way_t; v: val_t): boolean;
begin
  return !isundefined(data[w]) & data[w] = v;
end;

-- The bank runs its ops in pipeline order, each to its end before the next.
procedure Execute(d: dop_t);
var v: val_t;
begin
  switch d.kind
  case D_LOAD:
    assert DataIs(d.way, d.expect) "load returns a stale value";
    FreeSlot(d.c);
  case D_STORE:
    assert d.expect > 0 "store without a count";
    assert DataIs(d.way, d.expect - 1) "store merges into stale data";
    data[d.way] := d.expect;
    FreeSlot(d.c);
  case D_FWD, D_BINV:
    if d.w != NOWB then
      assert wbs[d.w].busy & wbs[d.w].line = d.line "read of a freed writeback entry";
      assert !isundefined(wbs[d.w].data) "snoop data misses a store";
      v := wbs[d.w].data;
    else
      assert DataIs(d.way, d.expect) "snoop data misses a store";
      v := data[d.way];
    endif;
    assert v = d.expect "snoop data misses a store";
    assert trk[d.line].waitData "snoop data nobody waits for";
    if d.kind = D_FWD then
      remote[d.line].val := v;
      if trk[d.line].op = RQ_GETS then
        remote[d.line].st := ST_S;
      else
        remote[d.line].st := ST_M;
      endif;
    else
      memory[d.line] := v;
    endif;
    Idle(d.line);
  case D_VICTIM:
    assert wbs[d.w].busy & wbs[d.w].line = d.line "victim copy into a freed writeback entry";
    assert DataIs(d.way, d.expect) "victim copy misses a store";
    wbs[d.w].data := data[d.way];
    wbs[d.w].copyBusy := false;
  case D_FILL:
    assert mshrs[d.m].fb = d.expect "fill installs a stale line";
    data[d.way] := mshrs[d.m].fb;
    mshrs[d.m].fbFree := true;
  endswitch;
end;

rule "bank executes its oldest data op"
  bankN > 0
==>
var d: dop_t;
begin
  d := bank[0];
  PopData(0);
  Execute(d);
endrule;

-- Fault: a victim copy overtakes the older ops of its bank.
ruleset i: 1..DEPTH - 1 do
  rule "victim copy overtakes"
    VICTIM_FIRST & i < bankN & bank[i].kind = D_VICTIM
  ==>
  var d: dop_t;
  begin
    d := bank[i];
    PopData(i);
    Execute(d);
  endrule;
endruleset;

rule "fill buffer runs its oldest op"
  fbqN > 0
==>
var f: fbop_t;
begin
  f := fbq[0];
  for j := 0 to FBOPS - 2 do
    if j + 1 < fbqN then fbq[j] := fbq[j + 1]; endif;
  endfor;
  fbqN := fbqN - 1;
  undefine fbq[fbqN];
  alias e: mshrs[f.m] do
    assert e.st != M_FREE & !isundefined(e.fb) "fill-buffer op after its fill buffer was freed";
    if f.op = OP_LOAD then
      assert e.fb = f.expect "load from the fill buffer is stale";
    else
      assert e.fb + 1 = f.expect "store merges into a stale fill buffer";
      e.fb := f.expect;
    endif;
    e.fbops := e.fbops - 1;
  end;
  FreeSlot(f.c);
endrule;

-- CLOCK

-- The walk of a completed MSHR: the request parked on it and its same-line
-- followers, in order, as far as the grant allows. After a COMP_UPG the
-- line is still in its way, so the walk works on the array.
procedure Walk(m: mshr_t);
var
  l: line_t;
  upg: boolean;
  stop: boolean;
  started: boolean;
  d: dop_t;
begin
  alias e: mshrs[m] do
    l := e.line;
    upg := e.upg;
    stop := false;
    started := false;
    for k: slot_t do
      for c: slot_t do
        if !stop & cores[c].st != C_FREE then
          if cores[c].seq = k & cores[c].line = l then
            if !started & !(cores[c].st = C_PMSHR & cores[c].m = m) then
              stop := true;
            elsif cores[c].st != C_PMSHR & cores[c].st != C_WAIT then
              stop := true;
            elsif cores[c].op = OP_STORE & e.grant = ST_S then
              cover "walk: S grant leaves a STORE behind" true;
              cores[c].st := C_LEFT;
              cores[c].m := m;
              stop := true;
            else
              started := true;
              if cores[c].op = OP_STORE then
                cover "walk: fill performs a STORE" !upg;
                cover "walk: COMP_UPG performs a STORE" upg;
                Store(l);
                e.stored := true;
              endif;
              cores[c].st := C_DATA;
              if upg then
                d := NewDop(D_LOAD, e.way, l);
                if cores[c].op = OP_STORE then d.kind := D_STORE; endif;
                d.c := c;
                PushData(d);
              else
                PushFbop(cores[c].op, m, c, stores[l]);
              endif;
            endif;
          endif;
        endif;
      endfor;
    endfor;
  end;
end;

-- The bank is one set, so every op of the pipeline meets every other.
ruleset vsel: way_t do
  rule "clock"
    ChoiceOk(vsel)
  ==>
  var
    write: boolean;
    row: row_t;
    t1Mshr: mshropt_t;
    t1Wb: wbopt_t;
    t1Resv: array [way_t] of boolean;
    allocM: mshropt_t;
    allocW: wbopt_t;
    allocLine: line_t;
    victimLine: line_t;
    h: wayopt_t;
    v: wayopt_t;
    m: mshropt_t;
    w: wbopt_t;
    st: cstate_t;
    next: cstate_t;
    taken: boolean;
    ans: answer_t;
    sendData: boolean;
    d: dop_t;
    mfree: array [mshr_t] of boolean;
    wfree: array [wb_t] of boolean;
    anyFree: boolean;
    issued: boolean;
    pick: sqopt_t;
    cpick: slotopt_t;
    nextS1: stage_t;
  begin
    -- T1 COMPARE
    -- The MSHR and writeback CAMs are read before this cycle's updates.
    if s1.valid then
      t1Mshr := MshrOn(s1.line);
      t1Wb := WbOn(s1.line);
      for u: way_t do
        t1Resv[u] := Reserved(u);
      endfor;
    endif;

    -- T2 DECIDE
    write := false;
    allocM := NOMSHR;
    allocW := NOWB;
    undefine allocLine;
    if s2.valid then
      row := s2.row;

      -- A CAM result of T1 counts only while its entry still holds the line.
      m := s2.mshrHit;
      if m != NOMSHR then
        if mshrs[m].st = M_FREE | mshrs[m].line != s2.line then m := NOMSHR; endif;
      endif;
      w := s2.wbHit;
      if w != NOWB then
        if !wbs[w].busy | wbs[w].line != s2.line then w := NOWB; endif;
      endif;
      h := Lookup(row, s2.line);

      switch s2.kind
      case K_FILL:
        alias e: mshrs[s2.m] do
          assert e.st = M_INSTALL "install without its MSHR";
          if e.upg then
            assert row[e.way].st = ST_S | row[e.way].st = ST_O "COMP_UPG install on a taken line";
            row[e.way].st := ST_M;
            e.fbFree := true;
          else
            assert row[e.way].st = ST_I "fill into a way that holds a line";
            row[e.way].tag := e.line;
            if e.grant = ST_E & e.stored then
              row[e.way].st := ST_M;
            else
              row[e.way].st := e.grant;
            endif;
            d := NewDop(D_FILL, e.way, e.line);
            d.m := s2.m;
            PushData(d);
          endif;
          write := true;
          e.st := M_ACK;
        end;

      case K_SNOOP:
        alias q: snps[s2.q] do
          if h != NOWAY then
            st := row[h].st;
          elsif w != NOWB then
            st := wbs[w].st;
          else
            st := ST_I;
          endif;

          next := st;
          sendData := false;
          ans := AN_NODATA;
          switch q.op
          case SN_FWD_S:
            if st = ST_M | st = ST_O | st = ST_E then
              ans := AN_FWDED;
              sendData := true;
              if st = ST_E then next := ST_S; else next := ST_O; endif;
            endif;
          case SN_FWD_X:
            if st = ST_M | st = ST_O | st = ST_E then
              ans := AN_FWDED;
              sendData := true;
            endif;
            next := ST_I;
          case SN_INV:
            assert st != ST_M & st != ST_E "INV reaches an exclusive copy";
            ans := AN_ACK;
            next := ST_I;
          case SN_BINV:
            if st = ST_M | st = ST_O then
              ans := AN_BINV_DATA;
              sendData := true;
            else
              ans := AN_ACK;
            endif;
            next := ST_I;
          endswitch;

          if h = NOWAY & w != NOWB & wbs[w].copyBusy & sendData then
            -- The victim's copy is still under way, so the snoop retries.
            cover "snoop: snoop retries on a writeback copy under way" true;
            q.st := Q_WAIT;
          else
            cover "snoop: snoop answered from a writeback entry" h = NOWAY & w != NOWB;
            cover "snoop: snoop takes a writeback entry whose copy is under way" h = NOWAY & w != NOWB & wbs[w].copyBusy;
            taken := st != ST_I & next = ST_I;

            if sendData then
              if q.op = SN_BINV then
                d := NewDop(D_BINV, 0, s2.line);
              else
                d := NewDop(D_FWD, 0, s2.line);
              endif;
              if h != NOWAY then
                d.way := h;
              else
                undefine d.way;
                d.w := w;
              endif;
              PushData(d);
            endif;

            if h != NOWAY & next != st then
              row[h].st := next;
              if next = ST_I then undefine row[h].tag; endif;
              write := true;
            elsif h = NOWAY & w != NOWB then
              wbs[w].st := next;
            endif;

            -- A UPG whose line is taken becomes a miss.
            if taken & m != NOMSHR then
              if mshrs[m].op = RQ_UPG & !mshrs[m].conv then
                cover "snoop: snoop converts a UPG" true;
                mshrs[m].conv := true;
              endif;
            endif;

            Answer(s2.line, ans);
            FreeSnoop(s2.q);
          endif;
        end;

      case K_CORE:
        alias c: cores[s2.c] do
          if h != NOWAY then st := row[h].st; else st := ST_I; endif;
          if c.op = OP_LOAD & h != NOWAY then
            d := NewDop(D_LOAD, h, s2.line);
            d.c := s2.c;
            PushData(d);
            c.st := C_DATA;
          elsif m != NOMSHR then
            c.st := C_PMSHR;
            c.m := m;
          elsif w != NOWB then
            cover "evict: core op waits for the PUTX of its line" true;
            c.st := C_PWB;
            c.w := w;
          elsif c.op = OP_STORE & (st = ST_E | st = ST_M) then
            if st = ST_E then
              row[h].st := ST_M;
              write := true;
            endif;
            Store(s2.line);
            d := NewDop(D_STORE, h, s2.line);
            d.c := s2.c;
            PushData(d);
            c.st := C_DATA;
          elsif c.op = OP_STORE & h != NOWAY then
            allocM := FreeMshr();
            if allocM = NOMSHR then
              c.st := C_PRES;
            else
              undefine mshrs[allocM];
              mshrs[allocM].st := M_SENT;
              mshrs[allocM].line := s2.line;
              mshrs[allocM].way := h;
              mshrs[allocM].op := RQ_UPG;
              allocLine := s2.line;
              c.st := C_PMSHR;
              c.m := allocM;
              SendRequest(s2.line, RQ_UPG);
            endif;
          else
            v := FirstInvalid(row);
            cover "ways: miss passes over a reserved invalid way" v != NOWAY & exists u: way_t do u != v & row[u].st = ST_I & Held(u) endexists;
            cover "ways: miss evicts beside a reserved invalid way" v = NOWAY & exists u: way_t do row[u].st = ST_I & Held(u) endexists;
            cover "ways: victim chosen between two lines" v = NOWAY & exists u: way_t do u != vsel & Eligible(row, u) endexists;
            if v = NOWAY & Eligible(row, vsel) then v := vsel; endif;
            allocM := FreeMshr();
            if v != NOWAY then
              if row[v].st = ST_M | row[v].st = ST_O then
                allocW := FreeWb();
              endif;
            endif;
            if v = NOWAY | allocM = NOMSHR
               | (allocW = NOWB & (row[v].st = ST_M | row[v].st = ST_O)) then
              allocM := NOMSHR;
              allocW := NOWB;
              c.st := C_PRES;
            else
              -- Victim
              cover "meet: victim copy queued behind a STORE to its way" exists i: 0..DEPTH - 1 do i < bankN & bank[i].kind = D_STORE & bank[i].way = v endexists;
              if allocW != NOWB then
                victimLine := row[v].tag;
                wbs[allocW].busy := true;
                wbs[allocW].line := victimLine;
                wbs[allocW].st := row[v].st;
                wbs[allocW].copyBusy := true;
                wbs[allocW].rsp := WR_NONE;
                undefine wbs[allocW].data;
                d := NewDop(D_VICTIM, v, victimLine);
                d.w := allocW;
                PushData(d);
                requests[victimLine].w := allocW;
                SendRequest(victimLine, RQ_PUTX);
              endif;
              if row[v].st != ST_I then
                row[v].st := ST_I;
                undefine row[v].tag;
                write := true;
              endif;
              undefine mshrs[allocM];
              mshrs[allocM].st := M_SENT;
              mshrs[allocM].line := s2.line;
              mshrs[allocM].way := v;
              if c.op = OP_LOAD then
                mshrs[allocM].op := RQ_GETS;
              else
                mshrs[allocM].op := RQ_GETX;
              endif;
              allocLine := s2.line;
              c.st := C_PMSHR;
              c.m := allocM;
              SendRequest(s2.line, mshrs[allocM].op);
            endif;
          endif;
        end;
      endswitch;

      if allocM != NOMSHR then
        mshrs[allocM].conv := false;
        mshrs[allocM].dat := false;
        mshrs[allocM].comp := false;
        mshrs[allocM].upg := false;
        mshrs[allocM].fwd := false;
        mshrs[allocM].stored := false;
        mshrs[allocM].fbops := 0;
        mshrs[allocM].fbFree := false;
        requests[allocLine].m := allocM;
      endif;
    endif;

    -- T1 BYPASS
    -- The row written at T2, the victim it moved into the writeback buffer,
    -- and the MSHR it allocated with its way reach the op one stage behind.
    if s1.valid then
      if s2.valid then
        cover "meet: snoop one stage behind a victim move of its line" allocW != NOWB & s1.kind = K_SNOOP & victimLine = s1.line;
        cover "evict: core op one stage behind a victim move of its line" allocW != NOWB & s1.kind = K_CORE & victimLine = s1.line;
        cover "meet: snoop one stage behind a UPG of its line" allocM != NOMSHR & s1.kind = K_SNOOP & allocLine = s1.line;
        cover "meet: op one stage behind a fill install" s2.kind = K_FILL;
        cover "meet: snoop one stage behind a STORE to its line" s2.kind = K_CORE & s1.kind = K_SNOOP & s2.line = s1.line & bankN > 0 & bank[bankN - 1].kind = D_STORE;
      endif;
      if write then s1.row := row; endif;
      if allocW != NOWB & !NO_WB_BYPASS then
        if victimLine = s1.line then t1Wb := allocW; endif;
      endif;
      if allocM != NOMSHR & !NO_MSHR_BYPASS then
        if allocLine = s1.line then t1Mshr := allocM; endif;
      endif;
      if allocM != NOMSHR & !NO_WAY_BYPASS then
        t1Resv[mshrs[allocM].way] := true;
      endif;
      s1.mshrHit := t1Mshr;
      s1.wbHit := t1Wb;
      s1.resv := t1Resv;
    endif;

    -- MSHR FILE
    for i: mshr_t do
      mfree[i] := false;
    endfor;
    for i: mshr_t do
      alias e: mshrs[i] do
        switch e.st
        case M_SENT:
          if e.dat | (e.comp & e.fwd) | e.upg then
            e.st := M_READY;
          endif;
        case M_READY:
          -- A walk on the array waits for room in the bank queue.
          if !e.upg | bankN + InFlight() + SLOTS <= DEPTH then
            Walk(i);
            e.st := M_WALKED;
          endif;
        case M_WALKED:
          if e.fbops = 0 | EARLY_FILL_DONE then
            e.st := M_FILL;
          endif;
        case M_ACK:
          assert trk[e.line].ph = P_L2ACK "COMP_ACK nobody waits for";
          Idle(e.line);
          e.st := M_DONE;
        case M_DONE:
          if e.fbFree then
            mfree[i] := true;
            undefine mshrs[i];
            mshrs[i].st := M_FREE;
          endif;
        else
        endswitch;
      end;
    endfor;

    -- WRITEBACK BUFFER
    for i: wb_t do
      wfree[i] := false;
      alias e: wbs[i] do
        cover "snoop: WB_STALE waits for the victim copy" e.busy & e.rsp = WR_STALE & e.copyBusy;
        if !e.busy then
        elsif e.rsp = WR_STALE & (!e.copyBusy | STALE_EARLY) then
          -- An INV can take the entry while its copy is under way, so WB_STALE
          -- waits for the copy as WB_GO does.
          assert e.st = ST_I "WB_STALE to an entry that holds its line";
          wfree[i] := true;
        elsif e.rsp = WR_GO & !e.copyBusy then
          assert e.st = ST_M | e.st = ST_O "WB_GO to an entry without its line";
          assert e.data = stores[e.line] "writeback data misses a store";
          assert trk[e.line].ph = P_L2WB "writeback data nobody waits for";
          memory[e.line] := e.data;
          Idle(e.line);
          wfree[i] := true;
        endif;
        if wfree[i] then
          undefine wbs[i];
          wbs[i].busy := false;
        endif;
      end;
    endfor;

    -- CORE TABLE WAKE-UP
    -- A free in the cycle an op parks wakes it as well.
    anyFree := (exists i: mshr_t do mfree[i] endexists) | (exists i: wb_t do wfree[i] endexists);
    for c: slot_t do
      switch cores[c].st
      case C_PRES:
        if anyFree then cores[c].st := C_WAIT; endif;
      case C_PWB:
        if wfree[cores[c].w] then cores[c].st := C_WAIT; undefine cores[c].w; endif;
      case C_PMSHR:
        if !WALK_WAKE_ONLY & mfree[cores[c].m] then
          cover "park: request parked after its walk wakes on the free" true;
          cores[c].st := C_WAIT;
          undefine cores[c].m;
        endif;
      case C_LEFT:
        if mfree[cores[c].m] then cores[c].st := C_WAIT; undefine cores[c].m; endif;
      else
      endswitch;
    endfor;

    -- T0 ISSUE
    -- Fill install first, then snoops, then core ops. Nothing issues while
    -- T2 writes the row, or while the bank queue lacks room for every op that
    -- may still reach T2.
    undefine nextS1;
    nextS1.valid := false;
    issued := false;
    if !write & bankN + InFlight() < DEPTH then
      for i: mshr_t do
        if !issued & mshrs[i].st = M_FILL then
          issued := true;
          mshrs[i].st := M_INSTALL;
          nextS1.kind := K_FILL;
          nextS1.m := i;
          nextS1.line := mshrs[i].line;
        endif;
      endfor;
      if !issued then
        pick := SNPQ;
        for q: sq_t do
          if snps[q].st = Q_WAIT then
            if pick = SNPQ then
              pick := q;
            elsif snps[q].seq < snps[pick].seq then
              pick := q;
            endif;
          endif;
        endfor;
        if pick != SNPQ then
          issued := true;
          snps[pick].st := Q_PIPE;
          nextS1.kind := K_SNOOP;
          nextS1.q := pick;
          nextS1.line := snps[pick].line;
        endif;
      endif;
      if !issued then
        cpick := NOSLOT;
        for c: slot_t do
          if cores[c].st = C_WAIT & Oldest(c) then
            if cpick = NOSLOT then
              cpick := c;
            elsif cores[c].seq < cores[cpick].seq then
              cpick := c;
            endif;
          endif;
        endfor;
        if cpick != NOSLOT then
          issued := true;
          cores[cpick].st := C_PIPE;
          nextS1.kind := K_CORE;
          nextS1.c := cpick;
          nextS1.line := cores[cpick].line;
        endif;
      endif;
      if issued then
        nextS1.valid := true;
        nextS1.row := ram;
      endif;
    endif;

    -- RAM WRITE AND STAGE ADVANCE
    if write then ram := row; endif;
    s2 := s1;
    s1 := nextS1;
  endrule;
endruleset;

-- RUN END

function Quiescent(): boolean;
begin
  if coreLeft != 0 | remoteLeft != 0 | bankN != 0 | fbqN != 0 | s1.valid | s2.valid then
    return false;
  endif;
  for c: slot_t do
    if cores[c].st != C_FREE then return false; endif;
  endfor;
  for q: sq_t do
    if snps[q].st != Q_FREE then return false; endif;
  endfor;
  for m: mshr_t do
    if mshrs[m].st != M_FREE | datMsg[m].valid | compMsg[m].kind != CK_NONE | fwdMsg[m].valid then
      return false;
    endif;
  endfor;
  for w: wb_t do
    if wbs[w].busy then return false; endif;
  endfor;
  for l: line_t do
    if trk[l].ph != P_IDLE | requests[l].op != RQ_NONE then return false; endif;
  endfor;
  return true;
end;

-- A run that stops with work left cannot leave its last state, which rumur
-- reports as a deadlock.
rule "finish and restart"
  Quiescent()
==>
begin
  Reset();
endrule;

-- INVARIANTS

-- The L2's state for a line: the grant an MSHR holds before its install, its
-- way, or its writeback entry.
function L2State(l: line_t): cstate_t;
var h: wayopt_t;
begin
  for m: mshr_t do
    if mshrs[m].st = M_READY | mshrs[m].st = M_WALKED | mshrs[m].st = M_FILL | mshrs[m].st = M_INSTALL then
      if mshrs[m].line = l then
        if mshrs[m].grant = ST_E & mshrs[m].stored then return ST_M; endif;
        return mshrs[m].grant;
      endif;
    endif;
  endfor;
  h := Lookup(ram, l);
  if h != NOWAY then return ram[h].st; endif;
  for w: wb_t do
    if wbs[w].busy then
      if wbs[w].line = l then return wbs[w].st; endif;
    endif;
  endfor;
  return ST_I;
end;

invariant "single writer or multiple readers"
  forall l: line_t do
    ((L2State(l) = ST_M | L2State(l) = ST_E) -> remote[l].st = ST_I)
    & ((remote[l].st = ST_M | remote[l].st = ST_E) -> L2State(l) = ST_I)
    & (L2State(l) = ST_O -> (remote[l].st = ST_I | remote[l].st = ST_S))
    & (remote[l].st = ST_O -> (L2State(l) = ST_I | L2State(l) = ST_S))
  endforall;

invariant "other copy holds the last store"
  forall l: line_t do
    remote[l].st != ST_I -> remote[l].val = stores[l]
  endforall;

invariant "one request per line"
  forall l: line_t do
    (MshrOn(l) = NOMSHR | WbOn(l) = NOWB)
    & forall m: mshr_t do
        forall n: mshr_t do
          (m != n & mshrs[m].st != M_FREE & mshrs[n].st != M_FREE) -> mshrs[m].line != mshrs[n].line
        endforall
      endforall
  endforall;

invariant "a way is reserved by one MSHR"
  forall m: mshr_t do
    forall n: mshr_t do
      (m != n & mshrs[m].st != M_FREE & mshrs[n].st != M_FREE) -> mshrs[m].way != mshrs[n].way
    endforall
  endforall;

invariant "line in at most one way"
  forall l: line_t do
    forall v: way_t do
      forall u: way_t do
        (u != v & ram[u].st != ST_I & ram[v].st != ST_I) -> (ram[u].tag != l | ram[v].tag != l)
      endforall
    endforall
  endforall;
