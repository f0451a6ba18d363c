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

  // Cycles a request may stay open once accepted
  longint unsigned bound = 20000;

  // Past this many images of a line, the bytes on which they differ become unknown
  int unsigned max_images = 32;

  akg_line_set image[bit [33:0]];
  akg_axi_burst write_log[$];
  akg_axi_burst folded[$];
  akg_axi_burst reads_open[$];
  akg_axi_burst reads_done[$];
  akg_axi_burst writes_open[$];

  int unsigned write_error_seen = 0;
  int unsigned reads_checked = 0;
  int unsigned writes_checked = 0;
  int unsigned beats_checked = 0;
  longint unsigned now = 0;

  function new(akg_mem_model mem, int unsigned parts);
    this.mem = mem;
    this.parts = parts;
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
  endfunction

  virtual function void read_accepted(akg_axi_burst b);
    b.bad = b.check_addr(parts);
    reads_open.push_back(b);
  endfunction

  virtual function void read_done(akg_axi_burst b);
    reads_done.push_back(b);
  endfunction

  virtual function void write_accepted(akg_axi_burst b);
    b.bad = b.check_addr(parts);
    b.lines(b.line_list);
    write_log.push_back(b);
    writes_open.push_back(b);
  endfunction

  virtual function void write_data_done(akg_axi_burst b);
    int unsigned low;
    int unsigned high;
    bit [39:0] a;
    if (b.bad == BAD_NONE) b.bad = b.check_wlast();
    if (b.bad != BAD_NONE) return;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      a = b.beat_addr(i);
      for (int unsigned k = low; k <= high; k++)
        if (b.wstrb[i][k]) b.wbyte[{a[39:5], 5'(k)}] = b.wdata[i][k*8+:8];
    end
  endfunction

  virtual function void write_done(akg_axi_burst b);
    remove(writes_open, b);
    writes_checked++;
    b.resolved = 1;
    if (b.bad != BAD_NONE) begin
      if (b.bresp == RESP_SLVERR) akg_report::pass();
      else akg_report::fail($sformatf("BRESP %0d, expected SLVERR for malformed %s", b.bresp, b.describe()));
      return;
    end
    if (b.bresp == RESP_OKAY) begin
      b.applied = 1;
      akg_report::pass();
      return;
    end
    b.uncertain = 1;
    foreach (b.line_list[i]) begin
      if (memory_error(b.line_list[i], b.addr_cycle, b.done_cycle, b.bresp)) begin
        akg_report::pass();
        return;
      end
    end
    akg_report::fail($sformatf("BRESP %0d, expected OKAY for %s (no memory error on its lines)", b.bresp, b.describe()));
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

  function bit memory_error(bit [33:0] line, longint unsigned from, longint unsigned to, bit [1:0] resp);
    foreach (mem.fetch_errors[i])
      if (mem.fetch_errors[i].line == line && mem.fetch_errors[i].cycle >= from && mem.fetch_errors[i].cycle <= to &&
          mem.fetch_errors[i].resp == resp)
        return 1;
    foreach (mem.write_errors[i])
      if (mem.write_errors[i].line == line && mem.write_errors[i].cycle >= from && mem.write_errors[i].cycle <= to &&
          mem.write_errors[i].resp == resp)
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

  // Add the images in which an optional write did or did not take effect
  local function void maybe_effect(ref akg_line_t list[$], input akg_axi_burst w, bit [33:0] line,
                                   ref akg_axi_burst partners[$]);
    akg_line_t result[$];
    akg_line_t value;
    result = list;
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

  // Mark bytes that a failed memory write left undefined
  local function void take_write_errors();
    akg_mem_event_t event_;
    while (write_error_seen < mem.write_errors.size()) begin
      event_ = mem.write_errors[write_error_seen++];
      if (!image.exists(event_.line)) begin
        image[event_.line] = new();
        image[event_.line].images.push_back('{akg_initial_line(event_.line), 64'd0});
      end
      foreach (image[event_.line].images[i]) image[event_.line].images[i].unknown |= event_.strb;
      foreach (write_log[i]) if (touches(write_log[i], event_.line)) write_log[i].uncertain = 1;
    end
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
    bit [33:0] touched[$];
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
    r.lines(touched);
    foreach (touched[t]) check_read_line(r, touched[t]);
  endfunction

  // Check every beat of a read that falls in one line against one allowed image of that line
  local function void check_read_line(akg_axi_burst r, bit [33:0] line);
    akg_line_t images[$];
    akg_axi_burst definite[$];
    akg_axi_burst optional[$];
    akg_axi_burst partners[$];
    akg_axi_burst w;
    bit [39:0] a;
    int unsigned beats[$];
    bit match;
    int unsigned first_bad;
    int unsigned matched;

    // Check responses, since a beat with an error carries undefined data
    for (int unsigned i = 0; i < r.rdata.size(); i++) begin
      a = r.beat_addr(i);
      if (a[39:6] != line) continue;
      if (r.rresp[i] == RESP_OKAY) beats.push_back(i);
      else if (memory_error(line, r.addr_cycle, r.beat_cycle[i], r.rresp[i])) akg_report::pass();
      else akg_report::fail($sformatf("RRESP %0d on beat %0d (addr %010h), expected OKAY for %s", r.rresp[i], i, a,
                                      r.describe()));
    end
    if (beats.size() == 0) return;

    // Apply writes answered before the read was accepted, and offer those outstanding with it
    foreach (write_log[j]) begin
      w = write_log[j];
      if (w.addr_cycle > r.done_cycle) break;
      if (w.bad != BAD_NONE || !touches(w, line)) continue;
      if (w.resolved && w.done_cycle < r.addr_cycle && w.applied && !w.uncertain) definite.push_back(w);
      else optional.push_back(w);
    end
    partners = folded;
    foreach (definite[j]) partners.push_back(definite[j]);
    foreach (optional[j]) partners.push_back(optional[j]);

    base_images(line, images);
    foreach (definite[j]) take_effect(images, definite[j], line, partners);
    foreach (optional[j]) maybe_effect(images, optional[j], line, partners);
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
      if (w.bad != BAD_NONE) continue;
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

  local function void check_age();
    foreach (reads_open[i]) begin
      if (!reads_open[i].done && !reads_open[i].late && now - reads_open[i].addr_cycle > bound) begin
        reads_open[i].late = 1;
        akg_report::fail($sformatf("read open for more than %0d cycles: %s", bound, reads_open[i].describe()));
      end
    end
    foreach (writes_open[i]) begin
      if (!writes_open[i].late && now - writes_open[i].addr_cycle > bound) begin
        writes_open[i].late = 1;
        akg_report::fail($sformatf("write open for more than %0d cycles: %s", bound, writes_open[i].describe()));
      end
    end
  endfunction
endclass
