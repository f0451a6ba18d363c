// Dirty lines dropped by invalidate

// A pure invalidate drops a dirty line without writing it back, so the line then holds memory's
// copy. When a step of such a command invalidates a line, memory's copy is offered to the
// scoreboard as one more image of the line, and every write to the line that the scoreboard has
// not folded yet may or may not have taken effect, because the order of a write and a step on
// one line is free. The images from before the step stay allowed, since a read that was open at
// the step may return them and a clean line holds memory's copy anyway.
class akg_drop_follower extends akg_commit_listener;
  akg_scoreboard scoreboard;
  akg_mem_model mem;
  bit dropping = 0;
  longint unsigned drops = 0;

  function new(akg_scoreboard scoreboard, akg_mem_model mem);
    this.scoreboard = scoreboard;
    this.mem = mem;
  endfunction

  virtual function void reset();
    dropping = 0;
  endfunction

  virtual function void commit(akg_commit_rec r);
    if (r.inv_valid && r.inv_cause == AKG_INV_MAINT && dropping) drop(r.inv_line);
  endfunction

  function void drop(bit [33:0] line);
    akg_line_t value;
    bit seen;
    drops++;
    if (!scoreboard.image.exists(line)) begin
      scoreboard.image[line] = new();
      scoreboard.image[line].images.push_back('{akg_initial_line(line), 64'd0});
    end
    value = '{mem.peek(line), 64'd0};
    seen = 0;
    foreach (scoreboard.image[line].images[i]) if (scoreboard.image[line].images[i] == value) seen = 1;
    if (!seen) scoreboard.image[line].images.push_back(value);
    foreach (scoreboard.write_log[i])
      foreach (scoreboard.write_log[i].line_list[k])
        if (scoreboard.write_log[i].line_list[k] == line) scoreboard.write_log[i].uncertain = 1;
  endfunction
endclass
