-- Commit, requesters and memory of both models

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
      write_hit(w);
      way[w].data := wval(i);
      gold[l] := wval(i);
      complete(i, OKAY, 0);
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

-- Clear the tables and load the two ways
procedure reset_tables(l0: Line; l1: Line; s0: 0..2; s1: 0..2);
begin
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

  -- Put l0 in way 0 and l1 in way 1 (state 0 invalid, 1 clean, 2 dirty)
  for w: WayIdx do
    undefine way[w];
    way[w].valid := false;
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

-- Check ownership and replacement in every state

invariant "a line lives in at most one way, MSHR or write-back entry"
  forall l: Line do places(l) <= 1 end;

invariant "replacement positions form a permutation"
  pos[0] != pos[1];
