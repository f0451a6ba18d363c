-- Line order, message level

const
  NOPS: 4;
  NLINES: 3;
  NMSHR: 2;
  NWB: 1;
  NTGT: 4;
  NERR: 2;
  VDIRTY: NOPS + 1;

  -- Set true to let a read forward from a full-line write-through entry
  FWD_WRITE_THROUGH: false;

type
  MState: enum {M_FREE, M_OPEN, M_CLOSED};

#include "slc_tables.m"

-- Mark the way of a write hit dirty
procedure write_hit(w: WayIdx);
begin
  way[w].dirty := true;
end;

#include "slc_rules.m"

-- Start from every mix of two cached lines, clean or dirty

ruleset l0: Line; l1: Line; s0: 0..2; s1: 0..2 do
startstate "start"
  reset_tables(l0, l1, s0, s1);
end;
end;

-- Commit front ops in issue order

rule "commit"
  ncommit < nissued & !replays(outcome(ncommit))
==>
begin
  commit(ncommit);
  ncommit := ncommit + 1;
  drain();
end;

-- Fill an MSHR once its line is in

ruleset m: MIdx do
rule "fill"
  mshr[m].st = M_CLOSED
==>
var
  d: Val;
  merged_read: boolean;
begin
  answer_targets(m, d, merged_read);

  -- Write the tag, or an invalid entry after an error
  if mshr[m].alloc then
    if mshr[m].fresp = OKAY then
      way[mshr[m].way].valid := true;
      way[mshr[m].way].line := mshr[m].line;
      way[mshr[m].way].dirty := writes_in(m) > 0;
      way[mshr[m].way].data := d;
      if merged_read then
        promote(mshr[m].way);
      end;
    else
      undefine way[mshr[m].way];
      way[mshr[m].way].valid := false;
    end;
  end;
  free_mshr(m);
  drain();
end;
end;

-- Check every line once all ops are answered and nothing is in flight

rule "quiescent"
  idle()
==>
begin
  for l: Line do
    if !failed[l] then
      assert current(l) = gold[l] "line lost its last write";
    end;
  end;
end;
