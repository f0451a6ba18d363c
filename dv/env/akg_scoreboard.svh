// Reference model and scoreboard

typedef struct {
  bit [511:0] data;
  bit [63:0] unknown;
} akg_line_t;

// Line images that the order rules still allow
class akg_line_set;
  akg_line_t images[$];
endclass

class akg_scoreboard extends akg_axi_listener;
  akg_mem_model mem;
  int unsigned parts;

  virtual akg_s_axi_if s_vif;

  // Cycles the oldest open request may stay open while memory owes nothing. This is the
  // testbench's limit for the traffic of its tests, the same as the port checker's a_progress and
  // below the Progress figure of the Specification chapter, which the port checker also checks.
  longint unsigned bound = 2048;
  local int unsigned oldest_serial;
  local bit oldest_seen;
  local longint unsigned oldest_age;

  // Past this many images of a line, the bytes on which they differ become unknown
  int unsigned max_images = 32;

  akg_line_set image[bit [33:0]];
  akg_axi_burst write_log[$];
  akg_axi_burst folded[$];
  akg_axi_burst reads_open[$];
  akg_axi_burst reads_done[$];
  akg_axi_burst writes_open[$];

  int unsigned write_error_seen = 0;
  int unsigned write_seen = 0;

  // Half-lines holding uncorrectable data, one bit per half, set by the error tests
  bit [1:0] uncorrectable[bit [33:0]];

  // Half-lines whose beats may be SLVERR without a fetch error, by line
  bit [1:0] may_fail[bit [33:0]];

  // Reads with half-lines that must be answered SLVERR, and writes that must be refused and never
  // take effect, each registered by an error test before the burst is sent
  bit [1:0] failing_halves[string];
  bit refused_keys[string];
  akg_axi_burst refused_writes[$];

  // Accept SLVERR on any read beat or write, for error storms
  bit any_read_error = 0;
  bit any_write_error = 0;

  // Lines whose last write-back memory refused once, so a second refusal loses the data
  bit evict_refused[bit [33:0]];
  int unsigned lines_lost = 0;
  int unsigned reads_checked = 0;
  int unsigned writes_checked = 0;
  int unsigned beats_checked = 0;
  longint unsigned now = 0;

  function new(akg_mem_model mem, int unsigned parts);
    this.mem = mem;
    this.parts = parts;
  endfunction

  // The monitor rebuilds its own bursts from the pins, so an expectation names the burst by its
  // direction, ID and address and is used up by the first burst that matches
  local function string key(akg_axi_burst b);
    return $sformatf("%s %02h %010h", b.write ? "W" : "R", b.id, b.addr);
  endfunction

  // Expect SLVERR on every beat of the read that falls in the given half-lines of a line
  function void expect_read_error(akg_axi_burst b, bit [33:0] line, bit [1:0] halves);
    failing_halves[$sformatf("%s:%09h", key(b), line)] = halves;
  endfunction

  // Expect the write to be answered SLVERR and never to take effect
  function void expect_write_refused(akg_axi_burst b);
    refused_keys[key(b)] = 1;
  endfunction

  function bit refused(akg_axi_burst b);
    foreach (refused_writes[i]) if (refused_writes[i] == b) return 1;
    return 0;
  endfunction

  local function bit [1:0] failing(akg_axi_burst b, bit [33:0] line);
    string name;
    name = $sformatf("%s:%09h", key(b), line);
    return failing_halves.exists(name) ? failing_halves[name] : 2'b00;
  endfunction

  local function void forget_failing(akg_axi_burst b);
    for (int unsigned i = 0; i < b.rdata.size(); i++)
      failing_halves.delete($sformatf("%s:%09h", key(b), b.beat_addr(i) >> 6));
  endfunction

  // Offer memory's copy of a line beside its images, for a dirty line that an invalidate dropped
  // while a read of it may be open. The test takes memory's copy alone once the read is done.
  function void offer_memory_copy(bit [33:0] line);
    if (!image.exists(line)) begin
      image[line] = new();
      image[line].images.push_back('{akg_initial_line(line), 64'd0});
    end
    add_image(image[line].images, '{mem.peek(line), 64'd0});
  endfunction

  function int unsigned outstanding();
    return reads_open.size() + writes_open.size();
  endfunction

  // Take the memory model's contents as the architectural image, after a reset
  function void resync();
    akg_line_set lines;
    reads_open.delete();
    reads_done.delete();
    writes_open.delete();
    write_log.delete();
    folded.delete();
    image.delete();
    foreach (mem.image[line]) begin
      lines = new();
      lines.images.push_back('{mem.image[line], 64'd0});
      image[line] = lines;
    end
    write_error_seen = mem.write_errors.size();
    write_seen = mem.writes.size();
    evict_refused.delete();
    mem.forget_front_writes();
  endfunction

  virtual function void read_accepted(akg_axi_burst b);
    b.bad = b.check_addr(parts);
    reads_open.push_back(b);
  endfunction

  // Mark the beats that read an uncorrectable half-line when the read ends
  virtual function void read_done(akg_axi_burst b);
    bit [39:0] a;
    b.uncorrectable.delete();
    for (int unsigned i = 0; i < b.rdata.size(); i++) begin
      a = b.beat_addr(i);
      b.uncorrectable.push_back(uncorrectable.exists(a[39:6]) && uncorrectable[a[39:6]][a[5]]);
    end
    reads_done.push_back(b);
  endfunction

  virtual function void write_accepted(akg_axi_burst b);
    int unsigned ops[bit [33:0]];
    b.bad = b.check_addr(parts);
    b.lines(b.line_list);
    write_log.push_back(b);
    writes_open.push_back(b);
    line_op_counts(b, ops);
    foreach (ops[line]) mem.front_write_accepted(line, ops[line]);
  endfunction

  // Count the line operations of a burst in each line, two for a WRAP burst's start line when it
  // visits that line twice
  local function void line_op_counts(akg_axi_burst b, ref int unsigned ops[bit [33:0]]);
    bit [33:0] line;
    bit [33:0] previous;
    ops.delete();
    if (b.size > 5) begin
      ops[b.addr[39:6]] = 1;
      return;
    end
    for (int unsigned i = 0; i < b.beats(); i++) begin
      line = b.beat_addr(i) >> 6;
      if (i == 0 || line != previous) ops[line] = (ops.exists(line) ? ops[line] : 0) + 1;
      previous = line;
    end
  endfunction

  // Give the lines in which a write strobes no byte
  local function void blank_lines(akg_axi_burst b, ref bit [33:0] result[$]);
    bit strobed[bit [33:0]];
    bit [39:0] a;
    int unsigned low;
    int unsigned high;
    result.delete();
    for (int unsigned i = 0; i < b.beats(); i++) begin
      a = b.beat_addr(i);
      b.lanes(i, low, high);
      if (!strobed.exists(a[39:6])) strobed[a[39:6]] = 0;
      for (int unsigned k = low; k <= high; k++) if (b.wstrb[i][k]) strobed[a[39:6]] = 1;
    end
    foreach (strobed[line]) if (!strobed[line]) result.push_back(line);
  endfunction

  virtual function void write_data_done(akg_axi_burst b);
    int unsigned low;
    int unsigned high;
    bit [39:0] a;
    bit [33:0] blank[$];
    if (b.bad == BAD_NONE) b.bad = b.check_wlast();
    if (b.bad != BAD_NONE) return;
    blank_lines(b, blank);
    foreach (blank[i]) mem.front_blank_open(blank[i], 0);
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      a = b.beat_addr(i);
      for (int unsigned k = low; k <= high; k++)
        if (b.wstrb[i][k]) b.wbyte[{a[39:5], 5'(k)}] = b.wdata[i][k*8+:8];
    end
  endfunction

  virtual function void write_done(akg_axi_burst b);
    bit [1:0] known;
    bit [1:0] code;
    bit [3:0] allowed;
    bit [3:0] others;
    bit exact;
    string text;
    int unsigned ops[bit [33:0]];
    bit [33:0] blank[$];
    remove(writes_open, b);
    writes_checked++;
    b.resolved = 1;
    line_op_counts(b, ops);
    foreach (ops[line]) mem.front_write_done(line, ops[line]);
    if (b.bad == BAD_NONE && b.wstrb.size() == b.beats()) begin
      blank_lines(b, blank);
      foreach (blank[i]) mem.front_blank_open(blank[i], 1);
    end
    if (b.bad != BAD_NONE) begin
      if (b.bresp == RESP_SLVERR) akg_report::pass();
      else akg_report::fail($sformatf("BRESP %0d, expected SLVERR for malformed %s", b.bresp, b.describe()));
      return;
    end

    // A write whose buffered data was uncorrectable is refused and changes nothing
    if (refused_keys.exists(key(b))) begin
      refused_keys.delete(key(b));
      refused_writes.push_back(b);
      b.applied = 0;
      if (b.bresp == RESP_SLVERR) akg_report::pass();
      else akg_report::fail($sformatf("BRESP %0d, expected SLVERR for %s with uncorrectable buffered data", b.bresp,
                                      b.describe()));
      return;
    end

    // Take the highest code among the lines, and offer every code a line of unknown code may add
    known = RESP_OKAY;
    others = 4'b0001;
    foreach (b.line_list[i]) begin
      line_code(b, b.line_list[i], code, exact, others);
      if (exact && code > known) known = code;
    end
    allowed = 0;
    for (int c = 0; c < 4; c++) if (others[c]) allowed[c > known ? c : known] = 1;
    if (b.bresp != RESP_OKAY) b.uncertain = 1;
    else b.applied = 1;
    // Memory refuses a write-through with either code, and B carries memory's code
    if (any_write_error) begin
      allowed[RESP_SLVERR] = 1;
      allowed[RESP_DECERR] = 1;
    end
    if (allowed[b.bresp]) begin
      akg_report::pass();
      return;
    end
    text = "";
    for (int c = 0; c < 4; c++) if (allowed[c]) text = {text, text == "" ? "" : " or ", $sformatf("%0d", c)};
    akg_report::fail($sformatf("BRESP %0d, expected %s for %s (%0d lines)", b.bresp, text, b.describe(),
                               b.line_list.size()));
  endfunction

  // Give the code of one line of a write where memory events tie it down, else the codes it may take.
  // A write-through carries the writer's own strobes and bytes, which ties it to the write. A fetch
  // error or a refused eviction on the line may or may not be the write's own, so its code is only offered.
  local function void line_code(akg_axi_burst b, bit [33:0] line, output bit [1:0] code, output bit exact,
                                ref bit [3:0] others);
    bit errors;
    bit through;
    code = RESP_OKAY;
    exact = 1;

    // Take the highest code of the line's write-throughs, as a WRAP write may make two
    through = 0;
    foreach (mem.writes[i]) if (write_through_of(b, line, mem.writes[i])) through = 1;
    foreach (mem.write_errors[i]) begin
      if (write_through_of(b, line, mem.write_errors[i])) begin
        through = 1;
        if (mem.write_errors[i].resp > code) code = mem.write_errors[i].resp;
      end
    end
    if (through) return;
    errors = 0;
    foreach (mem.fetch_errors[i]) begin
      if (mem.fetch_errors[i].line == line && mem.fetch_errors[i].cycle >= b.addr_cycle &&
          mem.fetch_errors[i].cycle <= b.done_cycle) begin
        others[mem.fetch_errors[i].resp] = 1;
        errors = 1;
      end
    end
    foreach (mem.write_errors[i]) begin
      if (mem.write_errors[i].line == line && mem.write_errors[i].cycle >= b.addr_cycle &&
          mem.write_errors[i].cycle <= b.done_cycle) begin
        others[mem.write_errors[i].resp] = 1;
        errors = 1;
      end
    end
    if (errors) exact = 0;
  endfunction

  // A partial write of the line inside the write's lifetime that carries only the write's bytes
  local function bit write_through_of(akg_axi_burst b, bit [33:0] line, akg_mem_event_t event_);
    if (event_.line != line || event_.cycle < b.addr_cycle || event_.cycle > b.done_cycle) return 0;
    if (event_.strb == '1 || event_.strb == '0) return 0;
    for (int k = 0; k < 64; k++) begin
      if (!event_.strb[k]) continue;
      if (!b.wbyte.exists({line, 6'(k)})) return 0;
      if (b.wbyte[{line, 6'(k)}] != event_.data[k*8+:8]) return 0;
    end
    return 1;
  endfunction

  virtual function void tick(longint unsigned cycle);
    now = cycle;
    take_write_errors();
    check_ready_reads();
    fold();
    check_age();
  endfunction

  // Report every request still open, at the end of a test
  function void final_check();
    foreach (reads_open[i])
      if (!reads_open[i].done) akg_report::fail($sformatf("read never completed: %s", reads_open[i].describe()));
    foreach (writes_open[i]) akg_report::fail($sformatf("write never completed: %s", writes_open[i].describe()));
    if (reads_done.size() != 0) begin
      check_ready_reads();
      foreach (reads_done[i]) akg_report::fail($sformatf("read left unchecked: %s", reads_done[i].describe()));
    end
    akg_report::info($sformatf("scoreboard: %0d reads (%0d beats) and %0d writes checked", reads_checked, beats_checked,
                               writes_checked));
  endfunction

  local function void remove(ref akg_axi_burst list[$], input akg_axi_burst b);
    foreach (list[i]) begin
      if (list[i] == b) begin
        list.delete(i);
        return;
      end
    end
  endfunction

  // Only a fetch error reaches a reader, since a lost write-back is not reported on later reads
  function bit fetch_error(bit [33:0] line, longint unsigned from, longint unsigned to, bit [1:0] resp);
    foreach (mem.fetch_errors[i])
      if (mem.fetch_errors[i].line == line && mem.fetch_errors[i].cycle >= from && mem.fetch_errors[i].cycle <= to &&
          mem.fetch_errors[i].resp == resp)
        return 1;
    return 0;
  endfunction

  local function bit touches(akg_axi_burst w, bit [33:0] line);
    foreach (w.line_list[i]) if (w.line_list[i] == line) return 1;
    return 0;
  endfunction

  // Two writes of different IDs that were outstanding together may take effect in either order
  local function bit free_pair(akg_axi_burst a, akg_axi_burst b);
    if (a.id == b.id) return 0;
    if (a.resolved && a.done_cycle < b.addr_cycle) return 0;
    if (b.resolved && b.done_cycle < a.addr_cycle) return 0;
    return 1;
  endfunction

  local function akg_line_t apply(akg_line_t value, akg_axi_burst w, bit [33:0] line);
    for (int k = 0; k < 64; k++) begin
      if (w.wbyte.exists({line, 6'(k)})) begin
        value.data[k*8+:8] = w.wbyte[{line, 6'(k)}];
        value.unknown[k] = 0;
      end
    end
    return value;
  endfunction

  // Return the bytes of a WRAP write's opening line operation on its start line, when the write
  // comes back to that line after the wrap, or zero
  local function bit [63:0] opening_bytes(akg_axi_burst w, bit [33:0] line);
    bit [63:0] mask;
    bit [39:0] a;
    int unsigned low;
    int unsigned high;
    int unsigned i;
    if (w.burst != BURST_WRAP || w.addr[39:6] != line || w.beat_addr(w.len) >> 6 != line) return 0;
    mask = 0;
    for (i = 0; i < w.beats() && w.beat_addr(i) >> 6 == line; i++) begin
      a = w.beat_addr(i);
      w.lanes(i, low, high);
      for (int unsigned k = low; k <= high; k++) if (w.wstrb[i][k]) mask[{a[5], 5'(k)}] = 1;
    end
    if (i == w.beats()) return 0;
    return mask;
  endfunction

  // Return the bytes of the closing line operation of such a write, the one after the wrap, or zero
  local function bit [63:0] closing_bytes(akg_axi_burst w, bit [33:0] line);
    bit [63:0] mask;
    bit [39:0] a;
    int unsigned low;
    int unsigned high;
    bit left;
    if (opening_bytes(w, line) == 0) return 0;
    mask = 0;
    left = 0;
    for (int unsigned i = 0; i < w.beats(); i++) begin
      a = w.beat_addr(i);
      if (a[39:6] != line) left = 1;
      else if (left) begin
        w.lanes(i, low, high);
        for (int unsigned k = low; k <= high; k++) if (w.wstrb[i][k]) mask[{a[5], 5'(k)}] = 1;
      end
    end
    return mask;
  endfunction

  local function akg_line_t apply_bytes(akg_line_t value, akg_axi_burst w, bit [33:0] line, bit [63:0] mask);
    for (int k = 0; k < 64; k++) begin
      if (mask[k] && w.wbyte.exists({line, 6'(k)})) begin
        value.data[k*8+:8] = w.wbyte[{line, 6'(k)}];
        value.unknown[k] = 0;
      end
    end
    return value;
  endfunction

  local function void add_image(ref akg_line_t list[$], input akg_line_t value);
    foreach (list[i]) if (list[i] == value) return;
    list.push_back(value);
  endfunction

  // Keep the number of images bounded by turning the bytes on which they differ unknown
  local function void limit_images(ref akg_line_t list[$]);
    akg_line_t merged;
    if (list.size() <= max_images) return;
    merged = list[0];
    foreach (list[i]) begin
      for (int k = 0; k < 64; k++)
        if (list[i].data[k*8+:8] != merged.data[k*8+:8] || list[i].unknown[k]) merged.unknown[k] = 1;
    end
    list.delete();
    list.push_back(merged);
  endfunction

  local function void base_images(bit [33:0] line, ref akg_line_t list[$]);
    list.delete();
    if (image.exists(line)) list = image[line].images;
    else list.push_back('{akg_initial_line(line), 64'd0});
  endfunction

  // Apply a write that took effect, with the orders that its free partners allow
  local function void take_effect(ref akg_line_t list[$], input akg_axi_burst w, bit [33:0] line,
                                  ref akg_axi_burst partners[$]);
    akg_line_t result[$];
    akg_line_t value;
    foreach (list[i]) begin
      value = apply(list[i], w, line);
      add_image(result, value);
      foreach (partners[p]) begin
        if (partners[p] != w && touches(partners[p], line) && free_pair(partners[p], w))
          add_image(result, apply(value, partners[p], line));
      end
    end
    list = result;
    limit_images(list);
  endfunction

  // Add the images in which an optional write did or did not take effect. A WRAP write that
  // visits its start line twice may also be seen between its two operations on that line. Unless
  // it is known to have been answered OKAY, it may also hold only its closing operation there,
  // because the fetch for the opening one can fail while the closing one hits or fetches again.
  local function void maybe_effect(ref akg_line_t list[$], input akg_axi_burst w, bit [33:0] line,
                                   ref akg_axi_burst partners[$]);
    akg_line_t result[$];
    akg_line_t value;
    bit [63:0] opening;
    bit [63:0] closing;
    result = list;
    opening = opening_bytes(w, line);
    closing = w.resolved && w.bresp == RESP_OKAY && !w.uncertain ? 64'd0 : closing_bytes(w, line);
    foreach (list[i]) begin
      if (opening != 0) add_image(result, apply_bytes(list[i], w, line, opening));
      if (closing != 0) add_image(result, apply_bytes(list[i], w, line, closing));
      value = apply(list[i], w, line);
      add_image(result, value);
      foreach (partners[p]) begin
        if (partners[p] != w && touches(partners[p], line) && free_pair(partners[p], w))
          add_image(result, apply(value, partners[p], line));
      end
    end
    list = result;
    limit_images(list);
  endfunction

  // Follow write-backs in the order memory answered them. A refused eviction is sent once more,
  // and only a second refusal loses the line, whose bytes are then unknown.
  local function void take_write_errors();
    akg_mem_event_t event_;
    bit refused;
    forever begin
      if (write_error_seen < mem.write_errors.size() &&
          (write_seen >= mem.writes.size() || mem.write_errors[write_error_seen].cycle <= mem.writes[write_seen].cycle)) begin
        event_ = mem.write_errors[write_error_seen++];
        refused = 1;
      end else if (write_seen < mem.writes.size()) begin
        event_ = mem.writes[write_seen++];
        refused = 0;
      end else break;

      // A partial write is a write-through, which memory leaves unchanged when it refuses it
      if (event_.strb != '1) continue;
      if (!refused) begin
        evict_refused.delete(event_.line);
        continue;
      end
      if (!evict_refused.exists(event_.line)) begin
        evict_refused[event_.line] = 1;
        continue;
      end
      evict_refused.delete(event_.line);
      lose_line(event_);
    end
  endfunction

  local function void lose_line(akg_mem_event_t event_);
    lines_lost++;
    akg_report::info($sformatf("scoreboard: write-back of line %09h refused twice, its bytes are unknown", event_.line));
    if (!image.exists(event_.line)) begin
      image[event_.line] = new();
      image[event_.line].images.push_back('{akg_initial_line(event_.line), 64'd0});
    end
    foreach (image[event_.line].images[i]) image[event_.line].images[i].unknown = '1;
    foreach (write_log[i])
      if (write_log[i].addr_cycle <= event_.cycle && touches(write_log[i], event_.line)) write_log[i].uncertain = 1;
  endfunction

  local function void check_ready_reads();
    bit ready;
    for (int i = 0; i < reads_done.size(); i++) begin
      ready = 1;
      foreach (write_log[j]) begin
        if (write_log[j].addr_cycle > reads_done[i].done_cycle) break;
        if (!write_log[j].data_known()) ready = 0;
      end
      if (!ready) continue;
      check_read(reads_done[i]);
      remove(reads_open, reads_done[i]);
      reads_done.delete(i);
      i--;
    end
  endfunction

  local function void check_read(akg_axi_burst r);
    int unsigned first;
    reads_checked++;
    beats_checked += r.rdata.size();

    // Predict SLVERR on every beat of a malformed read
    if (r.bad != BAD_NONE) begin
      foreach (r.rresp[i]) begin
        if (r.rresp[i] == RESP_SLVERR) akg_report::pass();
        else begin
          akg_report::fail($sformatf("RRESP %0d on beat %0d, expected SLVERR for malformed %s", r.rresp[i], i, r.describe()));
          break;
        end
      end
      return;
    end
    // Check each line operation on its own, so a WRAP burst may see its start line change between visits
    first = 0;
    for (int unsigned i = 1; i <= r.rdata.size(); i++) begin
      if (i == r.rdata.size() || r.beat_addr(i) >> 6 != r.beat_addr(first) >> 6) begin
        check_read_line(r, r.beat_addr(first) >> 6, first, i - 1);
        first = i;
      end
    end
    forget_failing(r);
  endfunction

  // Check the beats of one line operation against one allowed image of its line
  local function void check_read_line(akg_axi_burst r, bit [33:0] line, int unsigned first, int unsigned last);
    akg_line_t images[$];
    akg_axi_burst definite[$];
    akg_axi_burst optional[$];
    akg_axi_burst ordered[$];
    bit sure[$];
    akg_axi_burst partners[$];
    akg_axi_burst w;
    bit [39:0] a;
    int unsigned beats[$];
    bit match;
    int unsigned first_bad;
    int unsigned matched;
    bit [1:0] must_fail;

    // Check responses, since a beat with an error carries undefined data. A beat of an
    // uncorrectable half-line must be SLVERR.
    for (int unsigned i = first; i <= last; i++) begin
      a = r.beat_addr(i);
      must_fail = failing(r, line);
      if (must_fail[a[5]]) begin
        if (r.rresp[i] == RESP_SLVERR) akg_report::pass();
        else
          akg_report::fail($sformatf("RRESP %0d on beat %0d (addr %010h), expected SLVERR for uncorrectable buffered data, %s",
                                     r.rresp[i], i, a, r.describe()));
      end else if (i < r.uncorrectable.size() && r.uncorrectable[i]) begin
        if (r.rresp[i] == RESP_SLVERR) akg_report::pass();
        else
          akg_report::fail($sformatf("RRESP %0d on beat %0d (addr %010h), expected SLVERR for uncorrectable data, %s",
                                     r.rresp[i], i, a, r.describe()));
      end else if (r.rresp[i] == RESP_OKAY) beats.push_back(i);
      else if (fetch_error(line, r.addr_cycle, r.beat_cycle[i], r.rresp[i])) akg_report::pass();
      else if (r.rresp[i] == RESP_SLVERR && (any_read_error || (may_fail.exists(line) && may_fail[line][a[5]])))
        akg_report::pass();
      else akg_report::fail($sformatf("RRESP %0d on beat %0d (addr %010h), expected OKAY for %s", r.rresp[i], i, a,
                                      r.describe()));
    end
    if (beats.size() == 0) return;

    // Apply writes answered before the read was accepted, and offer those outstanding with it
    foreach (write_log[j]) begin
      w = write_log[j];
      if (w.addr_cycle > r.done_cycle) break;
      if (w.bad != BAD_NONE || refused(w) || !touches(w, line)) continue;
      ordered.push_back(w);
      sure.push_back(w.resolved && w.done_cycle < r.addr_cycle && w.applied && !w.uncertain);
      if (sure[$]) definite.push_back(w);
      else optional.push_back(w);
    end
    partners = folded;
    foreach (definite[j]) partners.push_back(definite[j]);
    foreach (optional[j]) partners.push_back(optional[j]);

    // Apply them in request order, because a write whose B carried an error may still have
    // changed some of its lines before a later write of the same ID changed them again.
    base_images(line, images);
    foreach (ordered[j]) begin
      if (sure[j]) take_effect(images, ordered[j], line, partners);
      else maybe_effect(images, ordered[j], line, partners);
    end
    foreach (optional[j]) maybe_effect(images, optional[j], line, partners);

    // Find an image that every beat agrees with
    first_bad = 0;
    matched = 0;
    foreach (images[m]) begin
      match = 1;
      foreach (beats[n]) begin
        a = r.beat_addr(beats[n]);
        for (int k = 0; k < 32; k++) begin
          int unsigned offset;
          offset = {a[5], 5'(k)};
          if (!images[m].unknown[offset] && images[m].data[offset*8+:8] != r.rdata[beats[n]][k*8+:8]) begin
            match = 0;
            break;
          end
        end
        if (!match) break;
      end
      if (match) begin
        matched = 1;
        break;
      end
    end
    if (matched) begin
      akg_report::pass(beats.size());
      return;
    end
    report_mismatch(r, line, beats, images[0], images.size(), definite.size(), optional.size());

    // List the writes the images came from, to make the failure readable
    if (akg_report::failed <= akg_report::max_messages) begin
      foreach (definite[j]) akg_report::info($sformatf("  before: %s", timeline(definite[j])));
      foreach (optional[j]) akg_report::info($sformatf("  outstanding: %s", timeline(optional[j])));
      foreach (r.rdata[i])
        akg_report::info($sformatf("  beat %0d at cycle %0d RRESP %0d", i, r.beat_cycle[i], r.rresp[i]));
    end
  endfunction

  local function string timeline(akg_axi_burst w);
    return $sformatf("%s AW %0d WLAST %0d B %0d BRESP %0d", w.describe(), w.addr_cycle, w.data_cycle, w.done_cycle,
                     w.bresp);
  endfunction

  local function void report_mismatch(akg_axi_burst r, bit [33:0] line, ref int unsigned beats[$],
                                       input akg_line_t expected, int unsigned count, int unsigned definite,
                                       int unsigned optional);
    bit [39:0] a;
    int unsigned offset;
    foreach (beats[n]) begin
      a = r.beat_addr(beats[n]);
      for (int k = 0; k < 32; k++) begin
        offset = {a[5], 5'(k)};
        if (!expected.unknown[offset] && expected.data[offset*8+:8] != r.rdata[beats[n]][k*8+:8]) begin
          akg_report::fail($sformatf(
                           "read data beat %0d byte %010h: got %02h, expected %02h (%0d images, %0d writes before, %0d outstanding) for %s accepted at cycle %0d",
                           beats[n], {line, 6'(offset)}, r.rdata[beats[n]][k*8+:8], expected.data[offset*8+:8], count,
                           definite, optional, r.describe(), r.addr_cycle));
          return;
        end
      end
    end
    akg_report::fail($sformatf("read of line %09h matches no allowed image for %s", line, r.describe()));
  endfunction

  // Fold a resolved write into the image once no open read was accepted before its response
  local function void fold();
    akg_axi_burst w;
    longint unsigned oldest;
    akg_line_t images[$];
    akg_axi_burst partners[$];
    oldest = '1;
    foreach (reads_open[i]) if (reads_open[i].addr_cycle < oldest) oldest = reads_open[i].addr_cycle;
    while (write_log.size() != 0) begin
      w = write_log[0];
      if (!w.resolved || w.done_cycle >= oldest) break;
      void'(write_log.pop_front());
      if (w.bad != BAD_NONE || refused(w)) continue;
      partners = folded;
      foreach (w.line_list[i]) begin
        base_images(w.line_list[i], images);
        if (w.applied && !w.uncertain) take_effect(images, w, w.line_list[i], partners);
        else maybe_effect(images, w, w.line_list[i], partners);
        if (!image.exists(w.line_list[i])) image[w.line_list[i]] = new();
        image[w.line_list[i]].images = images;
      end
      folded.push_back(w);
    end

    // Forget folded writes that no later write can be reordered with
    oldest = write_log.size() != 0 ? write_log[0].addr_cycle : now;
    while (folded.size() != 0 && folded[0].done_cycle < oldest) void'(folded.pop_front());
  endfunction

  // Age the oldest open request (reads from AR, writes from WLAST) in the cycles in which memory
  // owes nothing and neither side holds off a handshake
  local function void check_age();
    akg_axi_burst oldest;
    longint unsigned key;
    longint unsigned best;
    bit stalled;
    oldest = null;
    best = '1;
    foreach (reads_open[i]) begin
      if (reads_open[i].done || reads_open[i].addr_cycle >= best) continue;
      best = reads_open[i].addr_cycle;
      oldest = reads_open[i];
    end
    foreach (writes_open[i]) begin
      if (!writes_open[i].data_complete) continue;
      key = writes_open[i].data_cycle;
      if (key < best) begin
        best = key;
        oldest = writes_open[i];
      end
    end
    if (oldest == null || !oldest_seen || oldest.serial != oldest_serial) begin
      oldest_seen = oldest != null;
      if (oldest != null) oldest_serial = oldest.serial;
      oldest_age = 0;
      return;
    end
    stalled = !mem.idle() || (mem.vif.arvalid && !mem.vif.arready) || (mem.vif.awvalid && !mem.vif.awready) ||
              (mem.vif.wvalid && !mem.vif.wready);
    if (s_vif != null) stalled |= (s_vif.rvalid && !s_vif.rready) || (s_vif.bvalid && !s_vif.bready);
    if (stalled || bound == 0) return;
    oldest_age++;
    if (oldest_age == bound + 1 && !oldest.late) begin
      oldest.late = 1;
      akg_report::fail($sformatf("%s open for more than %0d cycles while memory owed nothing: %s",
                                 oldest.write ? "write" : "read", bound, oldest.describe()));
    end
  endfunction
endclass
