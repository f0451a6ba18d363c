// Error injection tests

localparam int AKG_RAM_MAX_W = 576;

// Handle on one behavioral RAM model. The probe bound into the model serves every access from its
// own process, because class code in a bound module cannot tell the instances of one module apart
// under Verilator.
class akg_ram_access;
  string path;
  int unsigned depth;
  int unsigned width;

  // Access handed to the probe
  bit flip;
  int unsigned row;
  int unsigned index;
  bit [AKG_RAM_MAX_W-1:0] data;
  bit served;
  event request;

  static akg_ram_access models[string];

  function new(string path, int unsigned depth, int unsigned width);
    string suffix;
    suffix = ".u_test_probe";

    // Cut the probe's own scope off the path
    for (int i = 0; i + suffix.len() <= path.len(); i++) begin
      if (path.substr(i, i + suffix.len() - 1) == suffix) begin
        path = path.substr(0, i - 1);
        break;
      end
    end
    this.path = path;
    this.depth = depth;
    this.width = width;
  endfunction

  task flip_bit(int unsigned row, int unsigned index);
    serve(1, row, index);
  endtask

  task peek(int unsigned row, output bit [AKG_RAM_MAX_W-1:0] value);
    serve(0, row, 0);
    value = data;
  endtask

  // Hand one access to the probe and wait until it is done, in the same time step
  local task serve(bit flip, int unsigned row, int unsigned index);
    if (row >= depth || (flip && index >= width)) begin
      akg_report::fail($sformatf("RAM %s has no row %0d bit %0d", path, row, index));
      return;
    end
    this.flip = flip;
    this.row = row;
    this.index = index;
    served = 0;
    ->request;
    wait (served);
  endtask

  static function void register(akg_ram_access model);
    models[model.path] = model;
  endfunction

  // Find the model whose path below the slice ends with the given instance path
  static function akg_ram_access find(string below_slice);
    string tail;
    tail = {"dut.", below_slice};
    foreach (models[path])
      if (path.len() >= tail.len() && path.substr(path.len() - tail.len(), path.len() - 1) == tail)
        return models[path];
    return null;
  endfunction
endclass

class akg_error_test extends akg_directed_test;
  int unsigned next_tag = 'h100;
  bit used_set[int unsigned];

  function new(akg_env env);
    super.new(env);
  endfunction

  function akg_ram_access ram(string below_slice);
    akg_ram_access model;
    model = akg_ram_access::find(below_slice);
    if (model == null) akg_report::fail($sformatf("%s: no RAM model at %s", name, below_slice));
    return model;
  endfunction

  function string tag_ram(int unsigned way);
    return $sformatf("u_tagpipe.u_array.g_way[%0d].u_ram", way);
  endfunction

  function int unsigned tag_entry_width();
    return 34 - $clog2(env.sets) + 2 + 6;
  endfunction

  function int unsigned fresh_set();
    int unsigned set;
    do set = $urandom_range(env.sets - 1); while (used_set.exists(set));
    used_set[set] = 1;
    return set;
  endfunction

  function bit [39:0] fresh_line(int unsigned set);
    return env.line_addr(next_tag++, set);
  endfunction

  function bit [511:0] expected_line(bit [39:0] addr);
    bit [511:0] value;
    for (int k = 0; k < 64; k++) value[k*8+:8] = expected_byte({addr[39:6], 6'(k)});
    return value;
  endfunction

  task write_line(bit [39:0] addr);
    akg_axi_burst b;
    b = line_op(1, addr, -1, 0);
    run_one(b);
    note_write(b);
    expect_true(b.done && b.bresp == RESP_OKAY,
                $sformatf("%s: write of %010h answered %0d", name, addr, b.bresp));
  endtask

  task read_line(bit [39:0] addr);
    akg_axi_burst b;
    b = line_op(0, addr, -1, 0);
    run_one(b);
  endtask

  // Fill every way of a set with dirty lines. Each new line is read three times after its write,
  // which lifts it to the top of its group, so the next fill in that group takes another way.
  task fill_set_dirty(int unsigned set, ref bit [39:0] lines[$]);
    bit [39:0] addr;
    for (int unsigned r = 0; r < env.ways; r++) begin
      addr = fresh_line(set);
      write_line(addr);
      repeat (3) read_line(addr);
      lines.push_back(addr);
    end
  endtask

  // Evict every line of a set with clean lines, each raised to the top of its group like above
  task evict_set(int unsigned set);
    bit [39:0] addr;
    for (int unsigned r = 0; r < 2 * env.ways; r++) begin
      addr = fresh_line(set);
      repeat (4) read_line(addr);
    end
  endtask

  // Return the index of the first full-line write of the line in memory's log, or -1
  function int find_write_back(bit [39:0] addr);
    foreach (env.mem.writes[i])
      if (env.mem.writes[i].line == addr[39:6] && env.mem.writes[i].strb == '1) return int'(i);
    return -1;
  endfunction

  task wait_write_back(bit [39:0] addr, output int index);
    int unsigned waited;
    waited = 0;
    index = find_write_back(addr);
    while (index < 0 && waited < 20000) begin
      idle(1);
      waited++;
      index = find_write_back(addr);
    end
  endtask

  // Check that a dirty line reached memory whole, unpoisoned and with its data
  task check_write_back(bit [39:0] addr, string what);
    int index;
    wait_write_back(addr, index);
    if (index < 0) begin
      akg_report::fail($sformatf("%s: line %010h was never written back", what, addr));
      return;
    end
    expect_true(env.mem.writes[index].data == expected_line(addr),
                $sformatf("%s: write-back of %010h carried wrong data", what, addr));
    expect_true(!env.mem.poison[addr[39:6]], $sformatf("%s: write-back of %010h was poisoned", what, addr));
  endtask

  // Flip the given bits in the row of every way of a set in one data bank
  task flip_data_rows(int unsigned set, int unsigned bank, int unsigned bits[$]);
    akg_ram_access model;
    model = ram(bank == 0 ? "u_data.u_bank0" : "u_data.u_bank1");
    if (model == null) return;
    for (int unsigned way = 0; way < env.ways; way++)
      foreach (bits[i]) model.flip_bit(set * env.ways + way, bits[i]);
  endtask

  // Find the row and bit offset at which a RAM holds a half-line, or give row -1
  task find_half_line(akg_ram_access model, bit [255:0] value, output int found, output int unsigned offset);
    bit [AKG_RAM_MAX_W-1:0] row;
    found = -1;
    offset = 0;
    for (int unsigned r = 0; r < model.depth; r++) begin
      model.peek(r, row);
      for (int unsigned o = 0; o + 256 <= model.width && o < 512; o += 256) begin
        if (row[o+:256] == value) begin
          found = int'(r);
          offset = o;
          return;
        end
      end
    end
  endtask

  // Flip one bit of a half-line where a buffer RAM holds it
  task flip_in_buffer(string below_slice, bit [255:0] value, int unsigned index, string what);
    akg_ram_access model;
    int row;
    int again;
    int unsigned offset;
    model = ram(below_slice);
    if (model == null) return;
    find_half_line(model, value, row, offset);
    if (row < 0) begin
      akg_report::fail($sformatf("%s: %s data not found in %s", name, what, below_slice));
      return;
    end
    model.flip_bit(row, offset + index);
    find_half_line(model, value, again, offset);
    if (again == row)
      akg_report::fail($sformatf("%s: flip in %s row %0d had no effect", name, below_slice, row));
    akg_report::info($sformatf("%s: %s, bit %0d of row %0d flipped in %s", name, what, offset + index, row,
                               below_slice));
  endtask
endclass

// Single-bit errors in every word of resident lines
class akg_test_flip_data_single extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "flip_data_single";
  endfunction

  virtual task body();
    int unsigned sets[$];
    bit [39:0] lines[$];
    bit [AKG_RAM_MAX_W-1:0] original[2][int unsigned];
    bit [AKG_RAM_MAX_W-1:0] row;
    akg_ram_access banks[2];
    int unsigned bits[$];
    int unsigned set;
    int unsigned restored;
    int unsigned groups;
    groups = env.ways / 4;
    banks[0] = ram("u_data.u_bank0");
    banks[1] = ram("u_data.u_bank1");
    if (banks[0] == null || banks[1] == null) return;

    // Write one dirty line into each group of three sets
    for (int s = 0; s < 3; s++) begin
      set = fresh_set();
      sets.push_back(set);
      for (int g = 0; g < groups; g++) begin
        lines.push_back(fresh_line(set));
        write_line(lines[$]);
      end
    end
    idle(200);
    akg_report::info($sformatf("%s: %0d dirty lines written in sets %p", name, lines.size(), sets));

    // Flip one bit in each word of every way's rows
    foreach (sets[s]) begin
      for (int unsigned way = 0; way < env.ways; way++)
        for (int b = 0; b < 2; b++) begin
          banks[b].peek(sets[s] * env.ways + way, row);
          original[b][sets[s]*env.ways+way] = row;
        end
      for (int b = 0; b < 2; b++) begin
        bits.delete();
        for (int word = 0; word < 4; word++) bits.push_back(72 * word + $urandom_range(71));
        flip_data_rows(sets[s], b, bits);
      end
    end

    // Read every line twice, since the first read also rewrites the row
    foreach (lines[i]) check_line(lines[i], $sformatf("%s first read", name));
    foreach (lines[i]) check_line(lines[i], $sformatf("%s second read", name));
    idle(200);

    // Expect the rows of the resident lines rewritten with their original code words
    foreach (sets[s]) begin
      for (int b = 0; b < 2; b++) begin
        restored = 0;
        for (int unsigned way = 0; way < env.ways; way++) begin
          banks[b].peek(sets[s] * env.ways + way, row);
          if (row == original[b][sets[s]*env.ways+way]) restored++;
        end
        expect_true(restored == groups, $sformatf("%s: set %0d bank %0d has %0d rows rewritten, expected %0d",
                                                  name, sets[s], b, restored, groups));
      end
    end
    akg_report::info($sformatf("%s: reads corrected, rows checked", name));

    // Evict the lines and read them back from memory
    foreach (sets[s]) evict_set(sets[s]);
    foreach (lines[i]) check_write_back(lines[i], name);
    foreach (lines[i]) check_line(lines[i], $sformatf("%s after eviction", name));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Double-bit errors in a clean line and in a dirty victim
class akg_test_flip_data_double extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "flip_data_double";
  endfunction

  // Pick two different data bits of one word
  function void two_bits(int unsigned word, ref int unsigned bits[$]);
    int unsigned first;
    int unsigned second;
    first = $urandom_range(63);
    do second = $urandom_range(63); while (second == first);
    bits.delete();
    bits.push_back(72 * word + first);
    bits.push_back(72 * word + second);
  endfunction

  virtual task body();
    akg_axi_burst b;
    bit [39:0] clean;
    bit [39:0] dirty;
    int unsigned clean_set;
    int unsigned dirty_set;
    int unsigned half;
    int unsigned bank;
    int unsigned word;
    int unsigned bits[$];
    int index;

    // Bring a clean line in by a read miss
    clean_set = fresh_set();
    clean = fresh_line(clean_set);
    read_line(clean);
    idle(200);

    // Break one word of one half in every way's row of the set
    half = $urandom_range(1);
    word = $urandom_range(3);
    two_bits(word, bits);
    flip_data_rows(clean_set, half, bits);
    env.scoreboard.uncorrectable[clean[39:6]] = 2'b01 << half;
    akg_report::info($sformatf("%s: clean line %010h, half %0d word %0d bits %p", name, clean, half, word, bits));

    // Read it whole and by halves
    repeat (2) begin
      b = line_op(0, clean, -1, 0);
      run_one(b);
      expect_true(b.done && b.rresp.size() == 2 && b.rresp[half] == RESP_SLVERR && b.rresp[1-half] == RESP_OKAY,
                  $sformatf("%s: line read of %010h answered %p, expected SLVERR on beat %0d only", name, clean,
                            b.rresp, half));
    end
    for (int h = 0; h < 2; h++) begin
      b = make(0, clean + 40'(32 * h), 0, 5, BURST_INCR, -1, 0);
      run_one(b);
      expect_true(b.done && b.rresp.size() == 1 && b.rresp[0] == (h == half ? RESP_SLVERR : RESP_OKAY),
                  $sformatf("%s: read of half %0d of %010h answered %p", name, h, clean, b.rresp));
    end

    // Make a dirty line and break one word of its row
    dirty_set = fresh_set();
    dirty = fresh_line(dirty_set);
    write_line(dirty);
    idle(200);
    bank = $urandom_range(1);
    word = $urandom_range(3);
    two_bits(word, bits);
    flip_data_rows(dirty_set, bank, bits);
    env.scoreboard.uncorrectable[dirty[39:6]] = 2'b01 << bank;
    akg_report::info($sformatf("%s: dirty line %010h, bank %0d word %0d bits %p", name, dirty, bank, word, bits));

    // Read it once, which leaves it dirty
    b = line_op(0, dirty, -1, 0);
    run_one(b);
    expect_true(b.done && b.rresp.size() == 2 && b.rresp[bank] == RESP_SLVERR && b.rresp[1-bank] == RESP_OKAY,
                $sformatf("%s: line read of %010h answered %p, expected SLVERR on beat %0d only", name, dirty,
                          b.rresp, bank));

    // Let the monitor hand the read to the scoreboard before the mark is dropped
    idle(1);
    env.scoreboard.uncorrectable.delete(dirty[39:6]);

    // Evict it and expect a poisoned write-back
    evict_set(dirty_set);
    wait_write_back(dirty, index);
    if (index < 0) akg_report::fail($sformatf("%s: dirty line %010h was never written back", name, dirty));
    else
      expect_true(env.mem.poison.exists(dirty[39:6]) && env.mem.poison[dirty[39:6]],
                  $sformatf("%s: write-back of %010h had m_axi_awuser[0] low", name, dirty));

    // Read the poisoned line back from memory
    b = line_op(0, dirty, -1, 0);
    run_one(b);
    expect_true(b.done && b.rresp.size() == 2 && b.rresp[0] == RESP_SLVERR && b.rresp[1] == RESP_SLVERR,
                $sformatf("%s: read of poisoned line %010h answered %p", name, dirty, b.rresp));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Errors in copy 0 of the tag entries of a set of dirty lines
class akg_test_flip_tag_one_copy extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "flip_tag_one_copy";
  endfunction

  virtual task body();
    bit [39:0] lines[$];
    akg_ram_access tags[$];
    bit [AKG_RAM_MAX_W-1:0] original[$];
    bit [AKG_RAM_MAX_W-1:0] after;
    int unsigned entry;
    int unsigned set;
    int unsigned first;
    int unsigned second;
    entry = tag_entry_width();
    for (int unsigned way = 0; way < env.ways; way++) begin
      tags.push_back(ram(tag_ram(way)));
      if (tags[way] == null) return;
    end

    set = fresh_set();
    fill_set_dirty(set, lines);
    idle(200);
    akg_report::info($sformatf("%s: %0d dirty lines in set %0d", name, lines.size(), set));

    // Flip one or two bits of copy 0 in every way
    for (int unsigned way = 0; way < env.ways; way++) begin
      tags[way].peek(set, after);
      original.push_back(after);
      first = $urandom_range(entry - 1);
      tags[way].flip_bit(set, first);
      if ($urandom_range(1)) begin
        do second = $urandom_range(entry - 1); while (second == first);
        tags[way].flip_bit(set, second);
      end
    end

    // Read every line, then expect both copies of every entry rewritten
    foreach (lines[i]) check_line(lines[i], $sformatf("%s read", name));
    idle(200);
    for (int unsigned way = 0; way < env.ways; way++) begin
      tags[way].peek(set, after);
      expect_true(after == original[way], $sformatf("%s: tag row of way %0d set %0d is %0h, expected %0h rewritten",
                                                  name, way, set, after, original[way]));
    end

    // Evict the lines and read them back from memory
    evict_set(set);
    foreach (lines[i]) check_write_back(lines[i], name);
    foreach (lines[i]) check_line(lines[i], $sformatf("%s after eviction", name));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// One flipped bit in each of the four RAMs that hold data without check bits
class akg_test_flip_buffers extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "flip_buffers";
  endfunction

  // Hold RREADY low while sixteen read hits of one ID wait in the read data buffer. Only the
  // last one is flipped, because the oldest few can already sit in registers of the return path.
  task read_buffer(int unsigned half);
    akg_axi_burst reads[$];
    bit [39:0] lines[$];
    bit [511:0] line;
    bit [7:0] id;
    int unsigned waited;
    id = 8'($urandom);
    for (int i = 0; i < 16; i++) begin
      lines.push_back(fresh_line(fresh_set()));
      write_line(lines[i]);
    end
    idle(200);
    env.axi.rready_pct = 0;
    foreach (lines[i]) begin
      reads.push_back(line_op(0, lines[i], id, 0));
      send(reads[i]);
    end
    waited = 0;
    while (env.s_vif.rvalid !== 1'b1 && waited < 2000) begin
      idle(1);
      waited++;
    end
    if (env.s_vif.rvalid !== 1'b1) akg_report::fail($sformatf("%s: no R beat while RREADY was low", name));
    idle(40);
    line = expected_line(lines[$]);
    flip_in_buffer("u_front.u_rdata.u_rdb", line[256*half+:256], $urandom_range(255),
                   $sformatf("half %0d of read %010h", half, lines[$]));
    env.axi.rready_pct = 100;
    foreach (reads[i]) begin
      env.axi.wait_done(reads[i], 50000);
      expect_true(reads[i].done && {reads[i].rdata[1], reads[i].rdata[0]} == expected_line(lines[i]),
                  $sformatf("%s: read of %010h returned data changed in the read data buffer", name, lines[i]));
    end
  endtask

  // Keep a partial write miss waiting for its fetch, with its data in the write data buffer
  task write_buffer();
    akg_axi_burst b;
    bit [39:0] addr;
    int unsigned fetches;
    int unsigned waited;
    addr = fresh_line(fresh_set());
    env.mem.fixed_latency = 400;
    b = line_op(1, addr, -1, 0);
    b.wstrb[0][0] = 0;
    fetches = env.mem.fetches.size();
    send(b);
    waited = 0;
    while (env.mem.fetches.size() == fetches && waited < 5000) begin
      idle(1);
      waited++;
    end
    if (env.mem.fetches.size() == fetches) akg_report::fail($sformatf("%s: partial write miss sent no fetch", name));
    idle(10);
    flip_in_buffer("u_front.u_write.u_wdb", b.wdata[1], $urandom_range(255),
                   $sformatf("upper half of write %010h", addr));
    env.axi.wait_done(b, 50000);
    note_write(b);
    env.mem.fixed_latency = 0;
    check_line(addr, $sformatf("%s write data buffer", name));
  endtask

  // Hold AWREADY and WREADY low while two evictions wait in the write-back buffer. The later
  // one is flipped, because the older one's first beat may already sit in the W registers.
  task write_back_buffer();
    akg_ram_access buffer;
    bit [39:0] victims[$];
    int unsigned sets[$];
    int unsigned half;
    int unsigned reads;
    int unsigned offset;
    bit [511:0] evicted;
    bit [511:0] line;
    int row;
    int found;
    buffer = ram("u_wbuf.u_data_ram");
    if (buffer == null) return;
    for (int i = 0; i < 2; i++) begin
      sets.push_back(fresh_set());
      victims.push_back(fresh_line(sets[i]));
      write_line(victims[i]);
    end
    idle(200);
    half = $urandom_range(1);
    line = expected_line(victims[1]);

    // Refuse W as well, since memory could otherwise take the beats ahead of AW
    env.mem.aw_ready_pct = 0;
    env.mem.w_ready_pct = 0;
    foreach (victims[i]) begin
      evicted = expected_line(victims[i]);
      reads = 0;
      find_half_line(buffer, evicted[256*half+:256], row, offset);
      while (row < 0 && reads < 4 * env.ways) begin
        read_line(fresh_line(sets[i]));
        idle(20);
        reads++;
        find_half_line(buffer, evicted[256*half+:256], row, offset);
      end
    end
    idle(30);
    flip_in_buffer("u_wbuf.u_data_ram", line[256*half+:256], $urandom_range(255),
                   $sformatf("half %0d of the second victim %010h", half, victims[1]));
    env.mem.aw_ready_pct = 100;
    env.mem.w_ready_pct = 100;
    foreach (victims[i]) begin
      wait_write_back(victims[i], found);
      if (found < 0) akg_report::fail($sformatf("%s: line %010h was never written back", name, victims[i]));
      else
        expect_true(env.mem.writes[found].data == expected_line(victims[i]),
                    $sformatf("%s: write-back of %010h carried data changed in the write-back buffer", name,
                              victims[i]));
      check_line(victims[i], $sformatf("%s write-back buffer", name));
    end
  endtask

  // Find the first beat of a fetch in the line buffer and flip a bit of it before the fill
  task line_buffer();
    akg_ram_access halves[2];
    akg_axi_burst b;
    bit [39:0] addr;
    bit [511:0] whole;
    bit [255:0] first_beat;
    bit [AKG_RAM_MAX_W-1:0] value;
    bit seen_first;
    bit seen_last;
    bit flipped;
    int unsigned waited;
    int unsigned index;
    halves[0] = ram("u_mshr.u_buffer_low");
    halves[1] = ram("u_mshr.u_buffer_high");
    if (halves[0] == null || halves[1] == null) return;
    addr = fresh_line(fresh_set());
    whole = env.mem.peek(addr[39:6]);
    first_beat = whole[255:0];
    env.mem.fixed_latency = 60;
    b = line_op(0, addr, -1, 0);
    send(b);

    // Watch for the first R beat of the fetch, then look for its row
    seen_first = 0;
    seen_last = 0;
    flipped = 0;
    waited = 0;
    index = $urandom_range(255);
    while (!flipped && waited < 5000) begin
      idle(1);
      waited++;
      if (seen_first) begin
        foreach (halves[h]) begin
          for (int unsigned row = 0; row < halves[h].depth && !flipped; row++) begin
            halves[h].peek(row, value);
            if (value == AKG_RAM_MAX_W'(first_beat)) begin
              halves[h].flip_bit(row, index);
              flipped = 1;
              akg_report::info($sformatf("%s: line buffer %0d row %0d bit %0d flipped for line %010h, %s", name, h,
                                         row, index, addr, seen_last ? "after the last beat" : "between the beats"));
            end
          end
        end
      end
      if (env.mem.vif.rvalid === 1'b1 && env.mem.vif.rready === 1'b1) begin
        if (env.mem.vif.rdata === first_beat && env.mem.vif.rlast === 1'b0) seen_first = 1;
        else if (seen_first && env.mem.vif.rlast === 1'b1) seen_last = 1;
      end
    end
    if (!flipped) akg_report::fail($sformatf("%s: first beat of line %010h not found in the line buffer", name, addr));
    env.axi.wait_done(b, 50000);
    env.mem.fixed_latency = 0;
    expect_true(b.done && {b.rdata[1], b.rdata[0]} == expected_line(addr),
                $sformatf("%s: fetch of %010h returned data changed in the line buffer", name, addr));
    check_line(addr, $sformatf("%s line buffer, cached copy", name));
  endtask

  virtual task body();
    read_buffer(1);
    read_buffer(0);
    write_buffer();
    write_back_buffer();
    line_buffer();
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the error test of the given name, or null
function automatic akg_test akg_create_error_test(string name, akg_env env);
  akg_test_flip_data_single flip_data_single;
  akg_test_flip_data_double flip_data_double;
  akg_test_flip_tag_one_copy flip_tag_one_copy;
  akg_test_flip_buffers flip_buffers;
  case (name)
    "flip_data_single": begin flip_data_single = new(env); return flip_data_single; end
    "flip_data_double": begin flip_data_double = new(env); return flip_data_double; end
    "flip_tag_one_copy": begin flip_tag_one_copy = new(env); return flip_tag_one_copy; end
    "flip_buffers": begin flip_buffers = new(env); return flip_buffers; end
    default: return null;
  endcase
endfunction
