// Retires after refused writes and bad fill words

class akg_retire_write_test extends akg_integrity_test;
  localparam string MLB_LOW = "u_mshr.u_buffer_low";
  localparam string MLB_HIGH = "u_mshr.u_buffer_high";

  int unsigned rounds_done = 0;

  function new(akg_env env);
    super.new(env);
  endfunction

  // Give the 64-bit words of a line that a write strobes
  function bit [7:0] written_words(akg_axi_burst b, bit [39:0] addr);
    bit [39:0] a;
    int unsigned low;
    int unsigned high;
    written_words = 0;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      a = b.beat_addr(i);
      if (a[39:6] != addr[39:6]) continue;
      b.lanes(i, low, high);
      for (int unsigned k = low; k <= high; k++) if (b.wstrb[i][k]) written_words[(32 * a[5] + k) / 8] = 1;
    end
  endfunction

  // Pick one of two texts, as a string so that no simulator pads the shorter one
  function string pick(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

  function bit [63:0] word_strobes(bit [7:0] words);
    for (int w = 0; w < 8; w++) word_strobes[8*w+:8] = {8{words[w]}};
  endfunction

  // Check every write of the line that memory took since the marks. None may be poisoned, and
  // every strobed byte must hold the expected data. With strict set, no strobe may fall outside
  // the allowed words or in a kept word. Give the number of writes.
  function int unsigned check_line_writes(bit [39:0] addr, int unsigned since_aw, int unsigned since_write,
                                          bit [7:0] allowed, bit [7:0] kept, bit strict, string what);
    bit [511:0] byte_mask;
    bit [63:0] strobes;
    bit poisoned[$];
    int unsigned k;
    for (int unsigned i = since_aw; i < aw_line.size(); i++)
      if (aw_line[i] == addr[39:6]) poisoned.push_back(aw_poison[i]);
    foreach (poisoned[i]) expect_true(!poisoned[i], $sformatf("%s: write %0d of %010h sent with poison", what, i, addr));
    k = 0;
    for (int unsigned i = since_write; i < env.mem.writes.size(); i++) begin
      if (env.mem.writes[i].line != addr[39:6]) continue;
      strobes = env.mem.writes[i].strb;
      for (int b = 0; b < 64; b++) byte_mask[b*8+:8] = {8{strobes[b]}};
      akg_report::info($sformatf("%s: memory took %010h at cycle %0d, strobes %016h", what, addr,
                                 env.mem.writes[i].cycle, strobes));
      expect_true(((env.mem.writes[i].data ^ expected_line(addr)) & byte_mask) == '0,
                  $sformatf("%s: write %0d of %010h carries data other than memory's copy and the applied writes", what,
                            k, addr));
      if (strict) begin
        expect_true((strobes & ~word_strobes(allowed)) == '0,
                    $sformatf("%s: write %0d of %010h strobes %016h, outside the applied words %016h", what, k, addr,
                              strobes, word_strobes(allowed)));
        expect_true((strobes & word_strobes(kept)) == '0,
                    $sformatf("%s: write %0d of %010h strobes %016h over memory's good words %016h", what, k, addr,
                              strobes, word_strobes(kept)));
      end
      k++;
    end
    expect_true(!(env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]]),
                $sformatf("%s: memory holds %010h poisoned", what, addr));
    return k;
  endfunction

  // Expect the class counted within the range and no other class, apart from those allowed any
  // count, then clear the log. Class 0 expects nothing.
  task check_log(int code, int unsigned low, int unsigned high, bit [15:0] any, string what);
    bit [31:0] status;
    bit [39:0] captured;
    int unsigned counts[16];
    take_log(counts, status, captured);
    for (int c = 1; c < 16; c++) begin
      if (c == code)
        expect_true(counts[c] >= low && counts[c] <= high,
                    $sformatf("%s: class %0d counted %0d, expected %0d to %0d", what, c, counts[c], low, high));
      else if (!any[c])
        expect_true(counts[c] == 0, $sformatf("%s: class %0d counted %0d, expected none", what, c, counts[c]));
    end
  endtask

  // Let partition 0 allocate in group 0 only, or in every group
  task group_zero(bit only);
    reg_write(AKG_SLC_GMASK_OFFSET(0), only ? 32'h1 : (32'h1 << (env.ways / 4)) - 1);
  endtask

  // Miss on another line of the set from partition 0, which evicts the bottom line of group 0
  task evict_bottom(int unsigned set, string what);
    akg_axi_burst b;
    b = line_op(0, fresh_line(set), -1, 0);
    run_one(b);
    expect_true(b.done, $sformatf("%s: eviction read of %010h did not complete", what, b.addr));
  endtask

  task stop_scrubber();
    bit slverr;
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL(0, AKG_SLC_SCRUB_INTERVAL_MIN), slverr);
  endtask

  task start_scrubber();
    bit slverr;
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL_RESET, slverr);
  endtask

  // Send the write and break its write data buffer row as soon as its data is there
  task send_broken(akg_axi_burst b, string what);
    watched.delete();
    watched_found.delete();
    watch(b);
    send(b);
    break_watched(1);
    expect_true(watched_found[0], $sformatf("%s: data of %s not found in the write data buffer", what, b.describe()));
  endtask
endclass

// A fetched fill with an uncorrectable line buffer word, then a write of other words

class akg_test_fill_bad_word_write extends akg_retire_write_test;
  function new(akg_env env);
    super.new(env);
    name = "fill_bad_word_write";
  endfunction

  // Flip two data bits of one word of the fetch's first beat in the line buffer, between the beats
  task break_first_beat(bit [39:0] addr, int unsigned word, string what);
    bit [511:0] whole;
    bit [63:0] words[$];
    string halves[2];
    akg_ram_access model;
    int unsigned bits[2];
    int unsigned waited;
    bit seen;
    int row;
    halves[0] = MLB_LOW;
    halves[1] = MLB_HIGH;
    whole = env.mem.peek(addr[39:6]);
    half_words(whole[255:0], words);
    seen = 0;
    waited = 0;
    while (!seen && waited < 5000) begin
      idle(1);
      waited++;
      if (env.mem.vif.rvalid === 1'b1 && env.mem.vif.rready === 1'b1 && env.mem.vif.rlast === 1'b0 &&
          env.mem.vif.rdata === whole[255:0])
        seen = 1;
    end
    idle(10);
    foreach (halves[h]) begin
      search_row(halves[h], words, 0, row);
      if (row < 0) continue;
      model = ram(halves[h]);
      bits[0] = 72 * word + $urandom_range(63);
      do bits[1] = 72 * word + $urandom_range(63); while (bits[1] == bits[0]);
      foreach (bits[i]) model.flip_bit(row, bits[i]);
      akg_report::info($sformatf("%s: data bits %p of word %0d flipped in row %0d of %s", what, bits, word, row,
                                 halves[h]));
      return;
    end
    akg_report::fail($sformatf("%s: first beat of %010h not found in the line buffer", what, addr));
  endtask

  // Wait for the last beat of the line's fetch on the manager port
  task wait_last_beat(bit [39:0] addr);
    bit [511:0] whole;
    int unsigned waited;
    whole = env.mem.peek(addr[39:6]);
    waited = 0;
    while (waited < 5000) begin
      @(negedge env.mem.vif.clk);
      waited++;
      if (env.mem.vif.rvalid === 1'b1 && env.mem.vif.rready === 1'b1 && env.mem.vif.rlast === 1'b1 &&
          env.mem.vif.rdata === whole[511:256])
        return;
    end
    akg_report::fail($sformatf("%s: last beat of the fetch of %010h not seen", name, addr));
  endtask

  // Build a write of other words than the bad one, either one 8-byte word or the whole high half
  function akg_axi_burst other_words(bit [39:0] addr);
    if ($urandom_range(1)) return make(1, {addr[39:6], 6'd32} + 40'(8 * $urandom_range(3)), 0, 3, BURST_INCR, -1, 0);
    return make(1, {addr[39:6], 6'd32}, 0, 5, BURST_INCR, -1, 0);
  endfunction

  // Run one round. Kind 0 merges a write miss into the fill and leaves the line to its retire,
  // kind 1 also evicts the line the given number of cycles after the write's B, and kind 2 sends a
  // read miss and then a write the given number of cycles after the fetch's last beat, which
  // replays until the fill and then hits the line.
  task round(int unsigned kind, int unsigned spacing, bit flip);
    akg_axi_burst read;
    akg_axi_burst write;
    bit [39:0] addr;
    int unsigned set;
    int unsigned word;
    int unsigned since_aw;
    int unsigned since_write;
    int unsigned since_fetch;
    int unsigned taken;
    int unsigned expected[int];
    bit refetched;
    string what;

    set = fresh_set();
    addr = fresh_line(set);
    word = $urandom_range(3);
    what = $sformatf("%s: %s, spacing %0d%s", name,
                     pick(kind == 0, "write merged into the fill",
                          pick(kind == 1, "write merged, line evicted", "read miss, then write hit")),
                     spacing, pick(flip, $sformatf(", word %0d bad", word), ", control"));
    akg_report::info(what);
    if (kind == 1) group_zero(1);
    clear_log();
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_fetch = env.mem.fetches.size();
    env.mem.fixed_latency = 60;
    env.mem.r_beat_gap = 100;
    if (flip) env.scoreboard.may_fail[addr[39:6]] = 2'b01;

    // Miss on the line and break the fetch's low half in the line buffer
    if (kind == 2) begin
      read = line_op(0, addr, -1, 0);
      if (flip) env.scoreboard.expect_read_error(read, addr[39:6], 2'b01);
      send(read);
    end else begin
      write = other_words(addr);
      note_write(write);
      send(write);
    end
    if (flip) break_first_beat(addr, word, what);
    if (kind == 2) begin
      wait_last_beat(addr);
      idle(spacing);
      write = other_words(addr);
      note_write(write);
      send(write);
      env.axi.wait_done(read, 20000);
      expect_true(read.done && read.rresp[0] == (flip ? RESP_SLVERR : RESP_OKAY) && read.rresp[1] == RESP_OKAY,
                  $sformatf("%s: read answered %p", what, read.rresp));
    end
    env.axi.wait_done(write, 20000);
    env.mem.fixed_latency = 0;
    env.mem.r_beat_gap = 0;
    expect_true(write.done && write.bresp == RESP_OKAY, $sformatf("%s: %s answered %0d", what, write.describe(),
                                                                  write.bresp));

    // Evict the line, or let the retire act and then evict whatever is left
    if (kind == 1) begin
      idle(spacing);
      evict_bottom(set, what);
      group_zero(0);
    end
    idle(300);
    if (kind != 1) evict_set(set);
    idle(300);
    env.scoreboard.may_fail.delete(addr[39:6]);

    // Check that memory kept its word and took the written words without poison
    refetched = fetch_count(addr, since_fetch) > 1;
    taken = check_line_writes(addr, since_aw, since_write, written_words(write, addr), flip ? 8'b1 << word : 8'b0,
                              flip && !refetched, what);
    expect_true(taken >= 1, $sformatf("%s: the applied write never reached memory", what));
    check_line(addr, what);
    if (flip) check_log(MLB_UE, 1, 2, 16'(1 << DATA_UE), what);
    else check_log(0, 0, 0, 0, what);
    rounds_done++;
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    stop_scrubber();
    clear_log();
    watch_writes();
    for (int unsigned kind = 0; kind < 3; kind++) round(kind, 0, 0);
    round(0, 0, 1);
    for (int unsigned spacing = 0; spacing <= 8; spacing++) round(1, spacing, 1);
    for (int unsigned spacing = 0; spacing <= 16; spacing++) round(2, spacing, 1);
    start_scrubber();
    akg_report::info($sformatf("%s: %0d rounds done", name, rounds_done));
  endtask
endclass

// A partial write miss merged into its fetched fill and refused for its buffered data

class akg_test_refused_write_merge extends akg_retire_write_test;
  function new(akg_env env);
    super.new(env);
    name = "refused_write_merge";
  endfunction

  // Run one round. Kind 0 sends the write alone, kind 1 merges a read of the line behind it, and
  // kind 2 evicts the line the given number of cycles after the write's B.
  task round(int unsigned kind, int unsigned spacing, bit flip);
    akg_axi_burst write;
    akg_axi_burst read;
    bit [39:0] addr;
    int unsigned set;
    int unsigned half;
    int unsigned since_aw;
    int unsigned since_write;
    int unsigned fetches;
    int unsigned waited;
    string what;

    set = fresh_set();
    addr = fresh_line(set);
    half = $urandom_range(1);
    what = $sformatf("%s: %s, half %0d, spacing %0d%s", name,
                     pick(kind == 0, "write alone", pick(kind == 1, "read merged behind", "line evicted")), half,
                     spacing, pick(flip, "", ", control"));
    akg_report::info(what);
    if (kind == 2) group_zero(1);
    clear_log();
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_cycle = env.sys.cycle;

    // Hold the fetch until the write's row is broken
    env.mem.hold_reads = 1;
    fetches = env.mem.fetches.size();
    write = make(1, {addr[39:6], 6'd0} + 40'(32 * half), 0, 5, BURST_INCR, -1, 0);
    if (flip) begin
      env.scoreboard.expect_write_refused(write);
      send_broken(write, what);
    end else begin
      note_write(write);
      send(write);
    end
    waited = 0;
    while (env.mem.fetches.size() == fetches && waited < 2000) begin
      idle(1);
      waited++;
    end
    expect_true(fetch_count(addr, fetches) == 1, $sformatf("%s: the write miss sent no fetch", what));
    if (kind == 1) begin
      read = line_op(0, addr, -1, 0);
      send(read);
      idle(20);
    end
    env.mem.hold_reads = 0;
    env.axi.wait_done(write, 20000);
    expect_true(write.done && write.bresp == (flip ? RESP_SLVERR : RESP_OKAY),
                $sformatf("%s: %s answered %0d", what, write.describe(), write.bresp));
    if (kind == 1) begin
      env.axi.wait_done(read, 20000);
      expect_true(read.done && read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY,
                  $sformatf("%s: merged read answered %p", what, read.rresp));
      expect_true(fetch_count(addr, fetches) == 1, $sformatf("%s: the read did not merge into the fetch", what));
    end

    // Evict the line and check what memory took
    if (kind == 2) begin
      idle(spacing);
      evict_bottom(set, what);
      group_zero(0);
    end
    idle(300);
    if (kind != 2) evict_set(set);
    idle(300);
    if (flip)
      expect_true(writes_of(addr, since_write) == 0 && addresses_of(addr, since_aw) == 0,
                  $sformatf("%s: memory took %0d writes and %0d addresses of %010h, expected none", what,
                            writes_of(addr, since_write), addresses_of(addr, since_aw), addr));
    void'(check_line_writes(addr, since_aw, since_write, 8'hFF, 8'h00, 0, what));
    check_line(addr, what);
    if (flip) check_log(WDB_UE, 1, 1, 0, what);
    else check_log(0, 0, 0, 0, what);
    rounds_done++;
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    stop_scrubber();
    clear_log();
    watch_writes();
    for (int unsigned kind = 0; kind < 3; kind++) round(kind, 0, 0);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      round(0, 0, 1);
      round(1, 0, 1);
    end
    for (int unsigned spacing = 0; spacing <= 8; spacing++) round(2, spacing, 1);
    start_scrubber();
    akg_report::info($sformatf("%s: %0d rounds done", name, rounds_done));
  endtask
endclass

// A refused write hit on a clean line, then an applied write before the eviction

class akg_test_refused_hit_then_write extends akg_retire_write_test;
  function new(akg_env env);
    super.new(env);
    name = "refused_hit_then_write";
  endfunction

  // Run one round. The refused write covers one half (kinds 0 and 2) or the whole line (kind 1).
  // The applied write is one 8-byte word anywhere in the line, or for kind 2 the whole other half,
  // sent the given number of cycles later.
  task round(int unsigned kind, int unsigned spacing, bit flip);
    akg_axi_burst refused;
    akg_axi_burst applied;
    bit [39:0] addr;
    int unsigned set;
    int unsigned since_aw;
    int unsigned since_write;
    int unsigned since_fetch;
    int unsigned taken;
    string what;

    set = fresh_set();
    addr = fresh_line(set);
    what = $sformatf("%s: %s refused, applied %s %0d cycles later%s", name, pick(kind == 1, "line write", "half write"),
                     pick(kind == 2, "other half", "word"), spacing, pick(flip, "", ", control"));
    akg_report::info(what);

    // Bring the line in clean
    read_line(addr);
    idle(50);
    clear_log();
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_fetch = env.mem.fetches.size();
    since_cycle = env.sys.cycle;

    // Send the refused write hit, then the applied write
    if (kind == 1) refused = line_op(1, addr, -1, 0);
    else refused = make(1, {addr[39:6], 6'd0} + 40'(32 * $urandom_range(1)), 0, 5, BURST_INCR, -1, 0);
    if (kind == 2) applied = make(1, {addr[39:6], 6'd0} + 40'(32 * (1 - refused.addr[5])), 0, 5, BURST_INCR, -1, 0);
    else applied = make(1, {addr[39:6], 6'd0} + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, -1, 0);
    if (flip) env.scoreboard.expect_write_refused(refused);
    else note_write(refused);
    note_write(applied);
    watched.delete();
    watched_found.delete();
    if (flip) watch(refused);
    send(refused);
    fork
      if (flip) break_watched(1);
      begin
        idle(spacing);
        send(applied);
      end
    join
    if (flip)
      expect_true(watched_found[0], $sformatf("%s: data of %s not found in the write data buffer", what,
                                              refused.describe()));
    env.axi.wait_done(refused, 20000);
    env.axi.wait_done(applied, 20000);
    expect_true(refused.done && refused.bresp == (flip ? RESP_SLVERR : RESP_OKAY),
                $sformatf("%s: %s answered %0d", what, refused.describe(), refused.bresp));
    expect_true(applied.done && applied.bresp == RESP_OKAY,
                $sformatf("%s: %s answered %0d", what, applied.describe(), applied.bresp));

    // Evict the line, and memory must take the applied word alone unless the line was fetched again
    idle(300);
    evict_set(set);
    idle(300);
    taken = check_line_writes(addr, since_aw, since_write, written_words(applied, addr), 8'h00,
                              flip && fetch_count(addr, since_fetch) == 0, what);
    expect_true(taken >= 1, $sformatf("%s: the applied write never reached memory", what));
    check_line(addr, what);
    if (flip) check_log(WDB_UE, 1, 1, 0, what);
    else check_log(0, 0, 0, 0, what);
    rounds_done++;
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    stop_scrubber();
    clear_log();
    watch_writes();
    for (int unsigned kind = 0; kind < 3; kind++) round(kind, 4, 0);
    for (int unsigned spacing = 0; spacing <= 20; spacing++) begin
      if (spacing % 2 == 0) for (int unsigned kind = 0; kind < 2; kind++) round(kind, spacing, 1);
      round(2, spacing, 1);
    end
    start_scrubber();
    akg_report::info($sformatf("%s: %0d rounds done", name, rounds_done));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_retire_write_test(string name, akg_env env);
  akg_test_fill_bad_word_write fill_bad_word_write;
  akg_test_refused_write_merge refused_write_merge;
  akg_test_refused_hit_then_write refused_hit_then_write;
  case (name)
    "fill_bad_word_write": begin fill_bad_word_write = new(env); return fill_bad_word_write; end
    "refused_write_merge": begin refused_write_merge = new(env); return refused_write_merge; end
    "refused_hit_then_write": begin refused_hit_then_write = new(env); return refused_hit_then_write; end
    default: return null;
  endcase
endfunction
