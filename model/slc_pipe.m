-- Tag pipeline, cycle level

const
  NOPS: 3;
  NLINES: 2;
  NMSHR: 1;
  NWB: 1;
  NTGT: 3;
  NERR: 1;
  NFLIP: 1;
  VDIRTY: NOPS + 1;

  -- Set true to let a read forward from a full-line write-through entry
  FWD_WRITE_THROUGH: false;

  -- Set false to let an ECC repair rewrite a reserved way
  REPAIR_GUARD: true;

  -- Set false to park an op on a full MSHR file even with a fill in flight
  PARK_FIX: true;

type
  Req: scalarset(2);
  Line: scalarset(NLINES);
  WayIdx: 0..1;
  WayOpt: 0..2;
  Pos: 0..1;
  OpIdx: 0..NOPS-1;
  OpCnt: 0..NOPS;
  MIdx: 0..NMSHR-1;
  MOpt: 0..NMSHR;
  WIdx: 0..NWB-1;
  WOpt: 0..NWB;
  TgtIdx: 0..NTGT-1;
  TgtCnt: 0..NTGT;
  Val: 0..VDIRTY;
  Count: 0..8;

  Kind: enum {RD, WRP, WRF};
  Resp: enum {OKAY, ERR};
  Outcome: enum {OC_REPLAY, OC_REPLAY_MSHR, OC_FAILED, OC_HIT, OC_MERGE, OC_FWD, OC_ALLOC, OC_NOALLOC};
  OpState: enum {OP_NONE, OP_QUEUED, OP_WAIT, OP_DONE, OP_RETIRED};
  MState: enum {M_FREE, M_OPEN, M_CLOSED, M_FILLING};
  StageKind: enum {S_BUB, S_FOP, S_FILL};
  WState: enum {W_FREE, W_WAITDATA, W_SENT};

  OpRec: record
    st: OpState;
    req: Req;
    kind: Kind;
    line: Line;
    exp: Val;
    rval: Val;
    resp: Resp;
  end;

  WayRec: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Val;
    ecc: boolean;
  end;

  Stage: record
    kind: StageKind;
    opi: OpIdx;
    mi: MIdx;
    rep: boolean;
    repway: WayIdx;
    rvalid: boolean;
    rline: Line;
    rdirty: boolean;
    oc: Outcome;
  end;

  MRec: record
    st: MState;
    line: Line;
    alloc: boolean;
    way: WayIdx;
    fetch: boolean;
    ntgt: TgtCnt;
    tgt: array [TgtIdx] of OpIdx;
    fresp: Resp;
    fdata: Val;
  end;

  WRec: record
    st: WState;
    line: Line;
    evict: boolean;
    whole: boolean;
    data: Val;
    op: OpIdx;
    retried: boolean;
  end;

  ARMsg: record
    valid: boolean;
    line: Line;
  end;

  AWMsg: record
    valid: boolean;
    line: Line;
    data: Val;
  end;

var
  op: array [OpIdx] of OpRec;
  nissued: OpCnt;
  ncommit: OpCnt;
  way: array [WayIdx] of WayRec;
  pos: array [WayIdx] of Pos;
  mshr: array [MIdx] of MRec;
  wb: array [WIdx] of WRec;
  arq: array [MIdx] of ARMsg;
  awq: array [WIdx] of AWMsg;
  mem: array [Line] of Val;
  gold: array [Line] of Val;
  pw: array [Line] of OpCnt;
  failed: array [Line] of boolean;
  nerr: 0..NERR;
  nflip: 0..NFLIP;
  pipe: array [0..4] of Stage;
  next_issue: OpCnt;
  parked: boolean;
  hold: 0..NTGT + 1;

-- Look up the tables

function wval(i: OpIdx): Val;
begin
  return i + 1;
end;

function reserved(w: WayIdx): boolean;
begin
  for m: MIdx do
    if mshr[m].st != M_FREE & mshr[m].alloc & mshr[m].way = w then
      return true;
    end;
  end;
  return false;
end;

function hitway(l: Line): WayOpt;
begin
  for w: WayIdx do
    if way[w].valid & way[w].line = l & !reserved(w) then
      return w;
    end;
  end;
  return 2;
end;

function mfind(l: Line): MOpt;
begin
  for m: MIdx do
    if mshr[m].st != M_FREE & mshr[m].line = l then
      return m;
    end;
  end;
  return NMSHR;
end;

function wfind(l: Line): WOpt;
begin
  for e: WIdx do
    if wb[e].st != W_FREE & wb[e].line = l then
      return e;
    end;
  end;
  return NWB;
end;

function mfree(): MOpt;
begin
  for m: MIdx do
    if mshr[m].st = M_FREE then
      return m;
    end;
  end;
  return NMSHR;
end;

function wfree(): WOpt;
begin
  for e: WIdx do
    if wb[e].st = W_FREE then
      return e;
    end;
  end;
  return NWB;
end;

function bottom(): WayIdx;
begin
  if pos[0] = 0 then
    return 0;
  end;
  return 1;
end;

function has_read(m: MIdx): boolean;
begin
  for t: TgtIdx do
    if t < mshr[m].ntgt then
      if op[mshr[m].tgt[t]].kind = RD then
        return true;
      end;
    end;
  end;
  return false;
end;

function writes_in(m: MIdx): OpCnt;
var
  n: OpCnt;
begin
  n := 0;
  for t: TgtIdx do
    if t < mshr[m].ntgt then
      if op[mshr[m].tgt[t]].kind != RD then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function last_write(m: MIdx; d: Val): Val;
var
  v: Val;
begin
  v := d;
  for t: TgtIdx do
    if t < mshr[m].ntgt then
      if op[mshr[m].tgt[t]].kind != RD then
        v := wval(mshr[m].tgt[t]);
      end;
    end;
  end;
  return v;
end;

function places(l: Line): Count;
var
  n: Count;
begin
  n := 0;
  for w: WayIdx do
    if way[w].valid & way[w].line = l & !reserved(w) then
      n := n + 1;
    end;
  end;
  for m: MIdx do
    if mshr[m].st != M_FREE & mshr[m].line = l then
      n := n + 1;
    end;
  end;
  for e: WIdx do
    if wb[e].st != W_FREE & wb[e].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Decide the outcome of a line op at commit

function outcome(i: OpIdx): Outcome;
var
  l: Line;
  m: MOpt;
  e: WOpt;
  b: WayIdx;
begin
  l := op[i].line;
  if failed[l] then
    return OC_FAILED;
  end;
  if hitway(l) != 2 then
    return OC_HIT;
  end;

  m := mfind(l);
  if m != NMSHR then
    if (mshr[m].st = M_OPEN | mshr[m].st = M_CLOSED) & mshr[m].ntgt < NTGT & (op[i].kind = RD | !has_read(m)) then
      return OC_MERGE;
    end;
    return OC_REPLAY;
  end;

  e := wfind(l);
  if e != NWB then
    if op[i].kind = RD & wb[e].whole & wb[e].st != W_WAITDATA then
      return OC_FWD;
    end;
    return OC_REPLAY;
  end;

  b := bottom();
  if !reserved(b) then
    if mfree() = NMSHR then
      return OC_REPLAY_MSHR;
    end;
    if way[b].valid & way[b].dirty & wfree() = NWB then
      return OC_REPLAY;
    end;
    return OC_ALLOC;
  end;

  if op[i].kind = RD then
    if mfree() = NMSHR then
      return OC_REPLAY_MSHR;
    end;
  else
    if wfree() = NWB then
      return OC_REPLAY;
    end;
  end;
  return OC_NOALLOC;
end;

-- Update the tables

procedure complete(i: OpIdx; r: Resp; d: Val);
begin
  if op[i].st != OP_WAIT then
    error "completion for an op that is not waiting";
  end;
  op[i].st := OP_DONE;
  op[i].resp := r;
  if op[i].kind = RD & r = OKAY then
    op[i].rval := d;
  end;
end;

procedure complete_err(i: OpIdx);
begin
  if op[i].st != OP_WAIT then
    error "completion for an op that is not waiting";
  end;
  op[i].st := OP_DONE;
  op[i].resp := ERR;
end;

-- Answer each requester in its own order
procedure drain();
var
  blocked: array [Req] of boolean;
begin
  for r: Req do
    blocked[r] := false;
  end;
  for i: OpIdx do
    if op[i].st = OP_QUEUED | op[i].st = OP_WAIT then
      blocked[op[i].req] := true;
    elsif op[i].st = OP_DONE then
      if !blocked[op[i].req] then
        if op[i].kind = RD & op[i].resp = OKAY then
          assert op[i].rval = op[i].exp "read returns a value other than the last write ordered before it";
        end;
        undefine op[i];
        op[i].st := OP_RETIRED;
      end;
    end;
  end;
end;

procedure promote(w: WayIdx);
begin
  if pos[w] = 0 then
    pos[w] := 1;
    pos[1 - w] := 0;
  end;
end;

procedure free_mshr(m: MIdx);
begin
  undefine mshr[m];
  mshr[m].st := M_FREE;
end;

procedure free_wb(e: WIdx);
begin
  undefine wb[e];
  wb[e].st := W_FREE;
end;

procedure alloc_mshr(m: MIdx; i: OpIdx; a: boolean; w: WayIdx);
begin
  undefine mshr[m];
  mshr[m].line := op[i].line;
  mshr[m].alloc := a;
  if a then
    mshr[m].way := w;
  end;
  mshr[m].ntgt := 1;
  mshr[m].tgt[0] := i;
  if op[i].kind = WRF then
    mshr[m].st := M_CLOSED;
    mshr[m].fetch := false;
    mshr[m].fresp := OKAY;
  else
    mshr[m].st := M_OPEN;
    mshr[m].fetch := true;
    arq[m].valid := true;
    arq[m].line := op[i].line;
  end;
end;

-- Forward a T4 tag write to the repairs of younger ops
procedure tag_written(w: WayIdx);
begin
  assert pipe[0].kind = S_BUB "T0 granted in a cycle in which T4 writes a tag";
  for s: 0..3 do
    if pipe[s].kind = S_FOP then
      if pipe[s].rep & pipe[s].repway = w then
        pipe[s].rvalid := way[w].valid;
        if way[w].valid then
          pipe[s].rline := way[w].line;
          pipe[s].rdirty := way[w].dirty;
        else
          undefine pipe[s].rline;
          undefine pipe[s].rdirty;
        end;
      end;
    end;
  end;
end;

procedure commit(i: OpIdx);
var
  l: Line;
  oc: Outcome;
  w: WayIdx;
  m: MOpt;
  e: WOpt;
begin
  l := op[i].line;
  oc := outcome(i);
  op[i].st := OP_WAIT;

  switch oc
  case OC_FAILED:
    complete_err(i);

  case OC_HIT:
    w := hitway(l);
    assert pw[l] = 0 "op passes an earlier write to its line";
    if op[i].kind = RD then
      op[i].exp := gold[l];
      complete(i, OKAY, way[w].data);
    else
      if !way[w].dirty then
        way[w].dirty := true;
        way[w].ecc := false;
        tag_written(w);
      end;
      way[w].data := wval(i);
      gold[l] := wval(i);
      complete(i, OKAY, 0);
      hold := hold + 1;
    end;
    promote(w);

  case OC_MERGE:
    m := mfind(l);
    assert pw[l] = writes_in(m) "op passes an earlier write to its line";
    if op[i].kind = RD then
      op[i].exp := last_write(m, gold[l]);
    else
      pw[l] := pw[l] + 1;
    end;
    mshr[m].tgt[mshr[m].ntgt] := i;
    mshr[m].ntgt := mshr[m].ntgt + 1;

  case OC_FWD:
    e := wfind(l);
    assert pw[l] = 0 "read passes an earlier write to its line";
    op[i].exp := gold[l];
    complete(i, OKAY, wb[e].data);

  case OC_ALLOC:
    assert pw[l] = 0 "op passes an earlier write to its line";
    w := bottom();
    if way[w].valid & way[w].dirty then
      e := wfree();
      undefine wb[e];
      wb[e].st := W_WAITDATA;
      wb[e].line := way[w].line;
      wb[e].evict := true;
      wb[e].whole := true;
      wb[e].data := way[w].data;
      wb[e].retried := false;
    end;
    alloc_mshr(mfree(), i, true, w);
    if op[i].kind = RD then
      op[i].exp := gold[l];
    else
      pw[l] := pw[l] + 1;
    end;

  case OC_NOALLOC:
    assert pw[l] = 0 "op passes an earlier write to its line";
    if op[i].kind = RD then
      op[i].exp := gold[l];
      alloc_mshr(mfree(), i, false, 0);
    else
      e := wfree();
      undefine wb[e];
      wb[e].st := W_WAITDATA;
      wb[e].line := l;
      wb[e].evict := false;
      wb[e].whole := FWD_WRITE_THROUGH & op[i].kind = WRF;
      wb[e].data := wval(i);
      wb[e].op := i;
      wb[e].retried := false;
      pw[l] := pw[l] + 1;
    end;

  else
    error "commit of an op that must replay";
  end;
end;

procedure bubble(s: 0..4);
begin
  undefine pipe[s];
  pipe[s].kind := S_BUB;
end;

-- Write the fill's tag at T0, or an invalid entry after an error
procedure fill_t0(m: MIdx);
var
  w: WayIdx;
begin
  if mshr[m].st != M_CLOSED then
    error "fill op for an MSHR without its line";
  end;
  mshr[m].st := M_FILLING;
  if mshr[m].alloc then
    w := mshr[m].way;
    if mshr[m].fresp = OKAY then
      way[w].valid := true;
      way[w].line := mshr[m].line;
      way[w].dirty := writes_in(m) > 0;
    else
      undefine way[w];
      way[w].valid := false;
    end;
    way[w].ecc := false;
  end;
end;

-- Merge the fill's targets at T4, write its data and free the entry
procedure fill_t4(m: MIdx);
var
  l: Line;
  d: Val;
  j: OpIdx;
  merged_read: boolean;
begin
  if mshr[m].st != M_FILLING then
    error "fill op commits for an MSHR that is not filling";
  end;
  l := mshr[m].line;
  if mshr[m].fresp = OKAY & mshr[m].fetch then
    d := mshr[m].fdata;
  end;
  merged_read := false;

  -- Merge targets in order
  for t: TgtIdx do
    if t < mshr[m].ntgt then
      j := mshr[m].tgt[t];
      if op[j].kind = RD & t > 0 then
        merged_read := true;
      end;
      if op[j].kind != RD then
        pw[l] := pw[l] - 1;
      end;
      if mshr[m].fresp = OKAY then
        if op[j].kind = RD then
          complete(j, OKAY, d);
        else
          d := wval(j);
          gold[l] := d;
          complete(j, OKAY, 0);
        end;
      else
        complete_err(j);
      end;
    end;
  end;

  -- Leave T0 empty for k-1 cycles after a fill with k targets
  hold := hold + mshr[m].ntgt - 1;

  -- Write the data array and promote a line that merged a read
  if mshr[m].alloc & mshr[m].fresp = OKAY then
    way[mshr[m].way].data := d;
    if merged_read then
      promote(mshr[m].way);
    end;
  end;
  free_mshr(m);
end;

-- Cancel the op at T4 and every younger front op
procedure replay(i: OpIdx; oc: Outcome);
var
  filling: boolean;
begin
  for s: 0..3 do
    if pipe[s].kind = S_FOP then
      bubble(s);
    end;
  end;
  next_issue := i;

  -- Park on a full MSHR file until a fill is granted. With a fill already past T0 the op
  -- replays at once instead, because that fill frees its entry without another grant.
  filling := exists m: MIdx do mshr[m].st = M_FILLING end;
  if oc = OC_REPLAY_MSHR & !(PARK_FIX & filling) then
    parked := true;
  end;
end;

-- Tell whether the op entering T4 writes a tag (ECC repair, or write hit on a clean line)
function t4_writes_tag(): boolean;
var
  w: WayOpt;
begin
  if pipe[4].kind != S_FOP then
    return false;
  end;
  if pipe[4].rep then
    if !(REPAIR_GUARD & reserved(pipe[4].repway)) then
      return true;
    end;
  end;
  if pipe[4].oc = OC_HIT & op[pipe[4].opi].kind != RD then
    w := hitway(op[pipe[4].opi].line);
    if w != 2 then
      if !way[w].dirty then
        return true;
      end;
    end;
  end;
  return false;
end;

function fill_ready(): MOpt;
begin
  for m: MIdx do
    if mshr[m].st = M_CLOSED then
      return m;
    end;
  end;
  return NMSHR;
end;


-- Start from every mix of two cached lines, clean or dirty

ruleset l0: Line; l1: Line; s0: 0..2; s1: 0..2 do
startstate "start"
  for i: OpIdx do
    undefine op[i];
    op[i].st := OP_NONE;
  end;
  nissued := 0;
  ncommit := 0;
  for m: MIdx do
    free_mshr(m);
    undefine arq[m];
    arq[m].valid := false;
  end;
  for e: WIdx do
    free_wb(e);
    undefine awq[e];
    awq[e].valid := false;
  end;
  for l: Line do
    mem[l] := 0;
    gold[l] := 0;
    pw[l] := 0;
    failed[l] := false;
  end;
  nerr := 0;
  pos[0] := 0;
  pos[1] := 1;
  nflip := 0;
  for s: 0..4 do
    bubble(s);
  end;
  next_issue := 0;
  parked := false;
  hold := 0;

  -- Put l0 in way 0 and l1 in way 1 (state 0 invalid, 1 clean, 2 dirty)
  for w: WayIdx do
    undefine way[w];
    way[w].valid := false;
    way[w].ecc := false;
  end;
  if s0 != 0 then
    way[0].valid := true;
    way[0].line := l0;
    way[0].dirty := s0 = 2;
    way[0].data := 0;
  end;
  if l1 != l0 & s1 != 0 then
    way[1].valid := true;
    way[1].line := l1;
    way[1].dirty := s1 = 2;
    way[1].data := 0;
  end;
  for w: WayIdx do
    if way[w].valid then
      if way[w].dirty then
        way[w].data := VDIRTY;
        gold[way[w].line] := VDIRTY;
      end;
    end;
  end;
end;
end;

-- Issue line ops from either requester

ruleset r: Req; k: Kind; l: Line do
rule "issue"
  nissued < NOPS
==>
begin
  op[nissued].st := OP_QUEUED;
  op[nissued].req := r;
  op[nissued].kind := k;
  op[nissued].line := l;
  nissued := nissued + 1;
end;
end;

-- Advance T0 to T4 by one cycle

rule "clock"
  true
==>
var
  i: OpIdx;
  m: MOpt;
  w: WayIdx;
  oc: Outcome;
begin

  -- Commit or replay at T4
  switch pipe[4].kind
  case S_FOP:
    i := pipe[4].opi;
    assert i = ncommit "front ops commit out of issue order";
    oc := pipe[4].oc;
    if oc = OC_REPLAY | oc = OC_REPLAY_MSHR | outcome(i) != oc then
      replay(i, oc);
    else
      -- Rewrite a tag that was read with one bad copy
      if pipe[4].rep then
        w := pipe[4].repway;
        if !(REPAIR_GUARD & reserved(w)) then
          way[w].valid := pipe[4].rvalid;
          if pipe[4].rvalid then
            way[w].line := pipe[4].rline;
            way[w].dirty := pipe[4].rdirty;
          else
            undefine way[w].line;
            undefine way[w].dirty;
            undefine way[w].data;
          end;
          way[w].ecc := false;
          tag_written(w);
        end;
      end;
      commit(i);
      ncommit := ncommit + 1;
    end;
  case S_FILL:
    fill_t4(pipe[4].mi);
  else
  end;
  drain();

  -- Decide the outcome at T3 against every older commit
  if pipe[3].kind = S_FOP then
    pipe[3].oc := outcome(pipe[3].opi);
  end;

  -- Shift the stages
  pipe[4] := pipe[3];
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  pipe[1] := pipe[0];
  bubble(0);

  -- Grant T0 for the next cycle, fills first
  m := fill_ready();
  if t4_writes_tag() | hold > 0 then
    if hold > 0 then
      hold := hold - 1;
    end;
  elsif m != NMSHR then
    pipe[0].kind := S_FILL;
    pipe[0].mi := m;
    fill_t0(m);
    parked := false;
  elsif !parked & next_issue < nissued then
    pipe[0].kind := S_FOP;
    pipe[0].opi := next_issue;
    pipe[0].rep := false;
    for v: WayIdx do
      if way[v].ecc then
        pipe[0].rep := true;
        pipe[0].repway := v;
        pipe[0].rvalid := way[v].valid;
        if way[v].valid then
          pipe[0].rline := way[v].line;
          pipe[0].rdirty := way[v].dirty;
        end;
      end;
    end;
    next_issue := next_issue + 1;
  end;
end;

-- Flip a bit in one copy of a tag entry

ruleset w: WayIdx do
rule "flip tag bit"
  nflip < NFLIP & way[w].valid & !way[w].ecc
==>
begin
  way[w].ecc := true;
  nflip := nflip + 1;
end;
end;

-- Send a write-back once its data arrives

ruleset e: WIdx do
rule "victim data arrives"
  wb[e].st = W_WAITDATA
==>
begin
  wb[e].st := W_SENT;
  awq[e].valid := true;
  awq[e].line := wb[e].line;
  awq[e].data := wb[e].data;
end;
end;

-- Answer memory requests in any order, with errors

ruleset m: MIdx; r: Resp do
rule "memory answers AR"
  arq[m].valid & (r = OKAY | nerr < NERR) &
  forall e: WIdx do !(awq[e].valid & awq[e].line = arq[m].line) end
==>
begin
  if mshr[m].st != M_OPEN | !mshr[m].fetch then
    error "R for an MSHR that is not waiting";
  end;
  mshr[m].st := M_CLOSED;
  mshr[m].fresp := r;
  if r = OKAY then
    mshr[m].fdata := mem[arq[m].line];
  else
    nerr := nerr + 1;
  end;
  undefine arq[m];
  arq[m].valid := false;
end;
end;

ruleset e: WIdx; r: Resp do
rule "memory answers AW"
  awq[e].valid & (r = OKAY | nerr < NERR)
==>
var
  l: Line;
begin
  if wb[e].st != W_SENT then
    error "B for a write-back entry that sent no AW";
  end;
  l := wb[e].line;
  if r = OKAY then
    mem[l] := awq[e].data;
  else
    nerr := nerr + 1;
  end;
  undefine awq[e];
  awq[e].valid := false;

  -- Retry a failed eviction once, then fail its line
  if wb[e].evict then
    if r = OKAY then
      free_wb(e);
    elsif !wb[e].retried then
      wb[e].retried := true;
      awq[e].valid := true;
      awq[e].line := l;
      awq[e].data := wb[e].data;
    else
      failed[l] := true;
      free_wb(e);
    end;
  else
    pw[l] := pw[l] - 1;
    if r = OKAY then
      gold[l] := wb[e].data;
      complete(wb[e].op, OKAY, 0);
    else
      complete_err(wb[e].op);
    end;
    free_wb(e);
    drain();
  end;
end;
end;

-- Check the lines once every op is answered

function current(l: Line): Val;
var
  w: WayOpt;
begin
  w := hitway(l);
  if w != 2 then
    return way[w].data;
  end;
  return mem[l];
end;

invariant "line keeps its last write"
  (nissued = NOPS &
   (forall i: OpIdx do op[i].st = OP_RETIRED end) &
   (forall m: MIdx do mshr[m].st = M_FREE end) &
   (forall e: WIdx do wb[e].st = W_FREE end)) ->
  forall l: Line do failed[l] | current(l) = gold[l] end;

invariant "a line lives in at most one way, MSHR or write-back entry"
  forall l: Line do places(l) <= 1 end;

invariant "replacement positions form a permutation"
  pos[0] != pos[1];

liveness "every accepted op completes"
  nissued = NOPS & forall i: OpIdx do op[i].st = OP_RETIRED end;
