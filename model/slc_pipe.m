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
  MState: enum {M_FREE, M_OPEN, M_CLOSED, M_FILLING};

#include "slc_tables.m"

type
  StageKind: enum {S_BUB, S_FOP, S_FILL};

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

var
  ecc: array [WayIdx] of boolean;
  nflip: 0..NFLIP;
  pipe: array [0..4] of Stage;
  next_issue: OpCnt;
  parked: boolean;
  hold: 0..NTGT + 1;

procedure bubble(s: 0..4);
begin
  undefine pipe[s];
  pipe[s].kind := S_BUB;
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

-- Write the tag of a write hit on a clean line, and hold T0 for a cycle
procedure write_hit(w: WayIdx);
begin
  if !way[w].dirty then
    way[w].dirty := true;
    ecc[w] := false;
    tag_written(w);
  end;
  hold := hold + 1;
end;

#include "slc_rules.m"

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
    ecc[w] := false;
  end;
end;

-- Merge the fill's targets at T4, write its data and free the entry
procedure fill_t4(m: MIdx);
var
  d: Val;
  merged_read: boolean;
begin
  if mshr[m].st != M_FILLING then
    error "fill op commits for an MSHR that is not filling";
  end;
  answer_targets(m, d, merged_read);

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

-- Start from every mix of two cached lines, clean or dirty, with the pipe empty

ruleset l0: Line; l1: Line; s0: 0..2; s1: 0..2 do
startstate "start"
  reset_tables(l0, l1, s0, s1);
  for w: WayIdx do
    ecc[w] := false;
  end;
  nflip := 0;
  for s: 0..4 do
    bubble(s);
  end;
  next_issue := 0;
  parked := false;
  hold := 0;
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
    if replays(oc) | outcome(i) != oc then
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
          ecc[w] := false;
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
  m := mfirst(M_CLOSED);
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
      if ecc[v] then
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
  nflip < NFLIP & way[w].valid & !ecc[w]
==>
begin
  ecc[w] := true;
  nflip := nflip + 1;
end;
end;

-- Check the lines once every op is answered

invariant "line keeps its last write"
  idle() -> forall l: Line do failed[l] | current(l) = gold[l] end;

liveness "every accepted op completes"
  nissued = NOPS & forall i: OpIdx do op[i].st = OP_RETIRED end;
