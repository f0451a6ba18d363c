-- Tables and updates of both models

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

function mfirst(st: MState): MOpt;
begin
  for m: MIdx do
    if mshr[m].st = st then
      return m;
    end;
  end;
  return NMSHR;
end;

function mfree(): MOpt;
begin
  return mfirst(M_FREE);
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

function replays(oc: Outcome): boolean;
begin
  return oc = OC_REPLAY | oc = OC_REPLAY_MSHR;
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

-- Answer a fill's targets in order, leaving the line's final data in d
procedure answer_targets(m: MIdx; var d: Val; var merged_read: boolean);
var
  l: Line;
  j: OpIdx;
begin
  l := mshr[m].line;
  if mshr[m].fresp = OKAY & mshr[m].fetch then
    d := mshr[m].fdata;
  end;
  merged_read := false;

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
end;

-- Find the settled state and the data a line holds

function idle(): boolean;
begin
  return nissued = NOPS &
    (forall i: OpIdx do op[i].st = OP_RETIRED end) &
    (forall m: MIdx do mshr[m].st = M_FREE end) &
    (forall e: WIdx do wb[e].st = W_FREE end);
end;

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
