// Dirty lines dropped by invalidate

typedef class akg_drop_follower;

// Pass each accepted write to the follower, after the scoreboard has listed its lines
class akg_drop_write_watch extends akg_axi_listener;
  akg_drop_follower follower;

  virtual function void write_accepted(akg_axi_burst b);
    follower.write_accepted(b);
  endfunction
endclass

// A pure invalidate drops a dirty line without writing it back, so the line then holds memory's
// copy. When a step of such a command invalidates a line, memory's copy is offered to the
// scoreboard as one more image of the line, and every write to the line that the scoreboard has
// not folded yet may or may not have taken effect, because the order of a write and a step on
// one line is free. The images from before the step stay allowed, since a read that was open at
// the step may return them and a clean line holds memory's copy anyway.
//
// The scoreboard applies the writes it is sure of before the ones that may or may not have taken
// effect. A write to the line that arrives after the step is therefore made optional as well while
// an optional write from before the step is still unfolded, so that the two are applied in their
// own order.
class akg_drop_follower extends akg_commit_listener;
  akg_scoreboard scoreboard;
  akg_mem_model mem;
  akg_drop_write_watch watch;
  bit dropping = 0;
  longint unsigned drops = 0;

  // Writes made optional, by line
  akg_axi_burst optional[bit [33:0]][$];

  function new(akg_scoreboard scoreboard, akg_mem_model mem);
    this.scoreboard = scoreboard;
    this.mem = mem;
    watch = new();
    watch.follower = this;
  endfunction

  virtual function void reset();
    dropping = 0;
    optional.delete();
  endfunction

  virtual function void commit(akg_commit_rec r);
    if (r.inv_valid && r.inv_cause == AKG_INV_MAINT && dropping) drop(r.inv_line);
  endfunction

  local function bit touches(akg_axi_burst w, bit [33:0] line);
    foreach (w.line_list[k]) if (w.line_list[k] == line) return 1;
    return 0;
  endfunction

  local function void make_optional(akg_axi_burst w, bit [33:0] line);
    w.uncertain = 1;
    optional[line].push_back(w);
  endfunction

  // Forget the optional writes of a line that the scoreboard has folded
  local function bit still_open(bit [33:0] line);
    bit logged;
    if (!optional.exists(line)) return 0;
    for (int i = optional[line].size() - 1; i >= 0; i--) begin
      logged = 0;
      foreach (scoreboard.write_log[j]) if (scoreboard.write_log[j] == optional[line][i]) logged = 1;
      if (!logged) optional[line].delete(i);
    end
    if (optional[line].size() == 0) optional.delete(line);
    return optional.exists(line);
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
    foreach (scoreboard.write_log[i]) if (touches(scoreboard.write_log[i], line)) make_optional(scoreboard.write_log[i], line);
  endfunction

  function void write_accepted(akg_axi_burst b);
    foreach (b.line_list[k]) if (still_open(b.line_list[k])) make_optional(b, b.line_list[k]);
  endfunction
endclass
