// Error injection tests

localparam int AKG_RAM_MAX_W = 648;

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

  // Reads seen on the enable since the last clear, with the shortest and longest gap between two
  longint unsigned reads;
  longint unsigned last_read_cycle;
  int unsigned last_read_row;
  longint unsigned gap_min;
  longint unsigned gap_max;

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

  function void note_read(longint unsigned cycle, int unsigned row);
    longint unsigned gap;
    if (reads != 0) begin
      gap = cycle - last_read_cycle;
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
    end
    reads++;
    last_read_cycle = cycle;
    last_read_row = row;
  endfunction

  function void clear_reads();
    reads = 0;
    gap_min = '1;
    gap_max = 0;
  endfunction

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

  // Row, bits and flipped value of the last flip_word call
  int last_row = -1;
  string last_ram;
  int unsigned last_bits[$];
  bit [AKG_RAM_MAX_W-1:0] last_flipped;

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

  // Split a line or a half-line into its 64-bit words, word 0 first
  function void line_words(bit [511:0] line, ref bit [63:0] words[$]);
    words.delete();
    for (int i = 0; i < 8; i++) words.push_back(line[64*i+:64]);
  endfunction

  function void half_words(bit [255:0] half, ref bit [63:0] words[$]);
    words.delete();
    for (int i = 0; i < 4; i++) words.push_back(half[64*i+:64]);
  endfunction

  // Find the row of a buffer RAM whose data words from the given word on match, or give -1
  task search_row(string below_slice, bit [63:0] words[$], int unsigned first, output int row);
    akg_ram_access model;
    bit [AKG_RAM_MAX_W-1:0] value;
    bit match;
    row = -1;
    model = ram(below_slice);
    if (model == null) return;
    if (72 * (first + words.size()) > model.width) return;
    for (int unsigned r = 0; r < model.depth; r++) begin
      model.peek(r, value);
      match = 1;
      foreach (words[i]) if (value[72*(first+i)+:64] != words[i]) match = 0;
      if (match) begin
        row = int'(r);
        return;
      end
    end
  endtask

  task find_row(string below_slice, bit [63:0] words[$], int unsigned first, output int row);
    search_row(below_slice, words, first, row);
    if (row < 0) akg_report::fail($sformatf("%s: data not found in %s (words %0d to %0d of a row, 72 bits each)", name,
                                            below_slice, first, first + words.size() - 1));
  endtask

  // Check that a strobe word holds the expected strobes
  task check_strobe_word(string below_slice, int row, int unsigned word, bit [63:0] strobes);
    akg_ram_access model;
    bit [AKG_RAM_MAX_W-1:0] value;
    model = ram(below_slice);
    if (model == null || row < 0) return;
    model.peek(row, value);
    expect_true(value[72*word+:64] == strobes, $sformatf("%s: %s row %0d holds strobes %016h, expected %016h", name,
                                                          below_slice, row, value[72*word+:64], strobes));
  endtask

  // Undo the last flip if the row still holds the flipped value. A retired line leaves its row
  // bad in an empty way, which the patrol scrubber would otherwise log again later.
  task restore_last();
    akg_ram_access model;
    bit [AKG_RAM_MAX_W-1:0] value;
    model = ram(last_ram);
    if (model == null || last_row < 0) return;
    model.peek(last_row, value);
    if (value != last_flipped) return;
    foreach (last_bits[i]) model.flip_bit(last_row, last_bits[i]);
  endtask

  // Flip one bit, or two bits of the same word, and check through peek that only they changed
  task flip_word(string below_slice, int row, int unsigned word, int unsigned count, string what);
    akg_ram_access model;
    bit [AKG_RAM_MAX_W-1:0] old_row;
    bit [AKG_RAM_MAX_W-1:0] new_row;
    bit [AKG_RAM_MAX_W-1:0] expected;
    int unsigned bits[$];
    int unsigned bit_index;
    model = ram(below_slice);
    if (model == null || row < 0) return;
    while (bits.size() < count) begin
      bit_index = 72 * word + $urandom_range(71);
      if (!(bit_index inside {bits})) bits.push_back(bit_index);
    end
    last_row = row;
    model.peek(row, old_row);
    expected = old_row;
    foreach (bits[i]) begin
      model.flip_bit(row, bits[i]);
      expected[bits[i]] = !expected[bits[i]];
    end
    model.peek(row, new_row);
    last_ram = below_slice;
    last_bits = bits;
    last_flipped = new_row;
    expect_true(new_row == expected, $sformatf("%s: flip of bits %p in %s row %0d did not take", name, bits, below_slice,
                                             row));
    akg_report::info($sformatf("%s: %s, bits %p of row %0d flipped in %s", name, what, bits, row, below_slice));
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
    bit [511:0] value;
    bit match;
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

    // Expect the row of every resident line rewritten with its original code words. The patrol
    // scrubber may rewrite the rows of empty ways too, so those are not counted.
    foreach (lines[i]) begin
      value = expected_line(lines[i]);
      set = env.set_of(lines[i]);
      for (int b = 0; b < 2; b++) begin
        restored = 0;
        for (int unsigned way = 0; way < env.ways; way++) begin
          match = 1;
          for (int word = 0; word < 4; word++)
            if (original[b][set*env.ways+way][72*word+:64] != value[256*b+64*word+:64]) match = 0;
          if (!match) continue;
          banks[b].peek(set * env.ways + way, row);
          if (row == original[b][set*env.ways+way]) restored++;
        end
        expect_true(restored == 1, $sformatf("%s: row of line %010h in bank %0d not rewritten", name, lines[i], b));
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
    akg_report::info($sformatf("%s: clean line %010h, half %0d word %0d bits %p", name, clean, half, word, bits));

    // Read it whole, then again whole and by halves. The first read retires the clean line, so
    // the later ones may return memory's copy instead of SLVERR.
    b = line_op(0, clean, -1, 0);
    env.scoreboard.expect_read_error(b, clean[39:6], 2'b01 << half);
    run_one(b);
    expect_true(b.done && b.rresp.size() == 2 && b.rresp[half] == RESP_SLVERR && b.rresp[1-half] == RESP_OKAY,
                $sformatf("%s: line read of %010h answered %p, expected SLVERR on beat %0d only", name, clean,
                          b.rresp, half));
    env.scoreboard.may_fail[clean[39:6]] = 2'b01 << half;
    b = line_op(0, clean, -1, 0);
    run_one(b);
    expect_true(b.done && b.rresp.size() == 2 && b.rresp[1-half] == RESP_OKAY,
                $sformatf("%s: second line read of %010h answered %p", name, clean, b.rresp));
    for (int h = 0; h < 2; h++) begin
      b = make(0, clean + 40'(32 * h), 0, 5, BURST_INCR, -1, 0);
      run_one(b);
      expect_true(b.done && b.rresp.size() == 1 && (b.rresp[0] == RESP_OKAY || (h == half && b.rresp[0] == RESP_SLVERR)),
                  $sformatf("%s: read of half %0d of %010h answered %p", name, h, clean, b.rresp));
    end
    idle(1);
    env.scoreboard.may_fail.delete(clean[39:6]);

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

// Single and double bit errors in each of the four buffer RAMs
class akg_test_flip_buffers extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "flip_buffers";
  endfunction

  // Hold RREADY low while sixteen read hits of one ID wait in the read data buffer. Only the
  // last one is flipped, because the oldest few can already sit in registers of the return path.
  task read_buffer(int unsigned half, int unsigned count);
    akg_axi_burst reads[$];
    bit [39:0] lines[$];
    bit [63:0] words[$];
    bit [511:0] line;
    bit [7:0] id;
    int unsigned waited;
    int row;
    id = 8'($urandom);
    for (int i = 0; i < 16; i++) begin
      lines.push_back(fresh_line(fresh_set()));
      write_line(lines[i]);
    end
    idle(200);
    env.axi.rready_pct = 0;
    foreach (lines[i]) begin
      reads.push_back(line_op(0, lines[i], id, 0));
      if (count == 2 && i == 15) env.scoreboard.expect_read_error(reads[i], lines[i][39:6], 2'b01 << half);
      send(reads[i]);
    end
    waited = 0;
    while (env.s_vif.rvalid !== 1'b1 && waited < 2000) begin
      idle(1);
      waited++;
    end
    if (env.s_vif.rvalid !== 1'b1) akg_report::fail($sformatf("%s: no R beat while RREADY was low", name));
    idle(40);

    // Flip bits of one word of the chosen half in the last read's slot
    line = expected_line(lines[$]);
    line_words(line, words);
    find_row("u_front.u_rdata.u_rdb", words, 0, row);
    flip_word("u_front.u_rdata.u_rdb", row, 4 * half + $urandom_range(3), count,
              $sformatf("half %0d of read %010h", half, lines[$]));
    env.axi.rready_pct = 100;

    // Expect corrected data, or SLVERR on the half with the bad word only
    foreach (reads[i]) begin
      env.axi.wait_done(reads[i], 50000);
      if (!reads[i].done) begin
        akg_report::fail($sformatf("%s: read of %010h never completed", name, lines[i]));
        continue;
      end
      for (int h = 0; h < 2; h++) begin
        line = expected_line(lines[i]);
        if (count == 2 && i == 15 && h == half)
          expect_true(reads[i].rresp[h] == RESP_SLVERR,
                      $sformatf("%s: beat %0d of read %010h answered %0d, expected SLVERR", name, h, lines[i],
                                reads[i].rresp[h]));
        else
          expect_true(reads[i].rresp[h] == RESP_OKAY && reads[i].rdata[h] == line[256*h+:256],
                      $sformatf("%s: beat %0d of read %010h answered %0d with data changed in the read data buffer",
                                name, h, lines[i], reads[i].rresp[h]));
      end
    end
  endtask

  // Keep a partial write miss waiting for its fetch, with its data in the write data buffer. A
  // double-bit error drops the write target, and the fill still brings memory's line in.
  task write_buffer(int unsigned count);
    akg_axi_burst b;
    bit [39:0] addr;
    bit [63:0] words[$];
    int unsigned fetches;
    int unsigned waited;
    int unsigned word;
    int row;
    addr = fresh_line(fresh_set());
    env.mem.fixed_latency = 400;
    b = line_op(1, addr, -1, 0);
    b.wstrb[0][0] = 0;
    if (count == 2) env.scoreboard.expect_write_refused(b);
    fetches = env.mem.fetches.size();
    send(b);
    waited = 0;
    while (env.mem.fetches.size() == fetches && waited < 5000) begin
      idle(1);
      waited++;
    end
    if (env.mem.fetches.size() == fetches) akg_report::fail($sformatf("%s: partial write miss sent no fetch", name));
    idle(10);

    // Find the row by its fully strobed upper half, then flip a data word or the strobe word
    half_words(b.wdata[1], words);
    find_row("u_front.u_write.u_wdb", words, 4, row);
    check_strobe_word("u_front.u_write.u_wdb", row, 8, {b.wstrb[1], b.wstrb[0]});
    word = $urandom_range(8);
    flip_word("u_front.u_write.u_wdb", row, word, count,
              $sformatf("%s of write miss %010h", word == 8 ? "strobes" : "data", addr));
    env.axi.wait_done(b, 50000);
    env.mem.fixed_latency = 0;
    if (count == 1) begin
      note_write(b);
      expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: write miss %010h answered %0d", name, addr, b.bresp));
    end else
      expect_true(b.done && b.bresp == RESP_SLVERR,
                  $sformatf("%s: write miss %010h answered %0d, expected SLVERR", name, addr, b.bresp));
    check_line(addr, $sformatf("%s write data buffer, fill target", name));
  endtask

  // Keep a partial write-through replaying behind another write-through of its line, whose B
  // memory holds back, and flip its row in the write data buffer meanwhile
  task write_buffer_through(int unsigned count);
    akg_axi_burst first;
    akg_axi_burst second;
    bit [39:0] addr;
    bit [63:0] words[$];
    bit slverr;
    int unsigned writes;
    int unsigned waited;
    int row;
    addr = fresh_line(fresh_set());
    env.apb.write(AKG_SLC_GMASK_OFFSET(0), 0, slverr);
    env.mem.hold_writes = 1;
    first = line_op(1, addr, -1, 0);
    first.wstrb[1] = 0;
    writes = env.mem.writes_done;
    send(first);
    note_write(first);
    idle(60);
    second = line_op(1, addr, -1, 0);
    second.wstrb[0] = 0;
    second.wstrb[1][31] = 0;
    if (count == 2) env.scoreboard.expect_write_refused(second);
    send(second);
    idle(60);
    half_words(second.wdata[1], words);
    void'(words.pop_back());
    find_row("u_front.u_write.u_wdb", words, 4, row);
    flip_word("u_front.u_write.u_wdb", row, 4 + $urandom_range(2), count,
              $sformatf("data of write-through %010h", addr));
    env.mem.hold_writes = 0;
    env.axi.wait_done(first, 50000);
    env.axi.wait_done(second, 50000);
    expect_true(first.done && first.bresp == RESP_OKAY,
                $sformatf("%s: first write-through of %010h answered %0d", name, addr, first.bresp));
    if (count == 1) begin
      note_write(second);
      expect_true(second.done && second.bresp == RESP_OKAY,
                  $sformatf("%s: second write-through of %010h answered %0d", name, addr, second.bresp));
    end else
      expect_true(second.done && second.bresp == RESP_SLVERR,
                  $sformatf("%s: second write-through of %010h answered %0d, expected SLVERR", name, addr,
                            second.bresp));
    waited = 0;
    while (env.mem.writes_done < writes + count && waited < 2000) begin
      idle(1);
      waited++;
    end
    idle(20);
    expect_true(env.mem.writes_done == writes + (count == 1 ? 2 : 1),
                $sformatf("%s: memory took %0d writes of %010h, expected %0d", name, env.mem.writes_done - writes,
                          addr, count == 1 ? 2 : 1));
    expect_true(env.mem.peek(addr[39:6]) == expected_line(addr),
                $sformatf("%s: memory holds the wrong data for write-through %010h", name, addr));
    env.apb.write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4), slverr);
  endtask

  // Evict dirty lines while memory refuses AW and W, one more than the write-back buffer holds
  // checked ahead of the W channel. The last one is flipped, because its row has not been read
  // yet, while the rows of the others may already be held.
  localparam int unsigned HELD_LINES = 4;

  task hold_evictions(ref bit [39:0] victims[$], output int row);
    bit [63:0] words[$];
    int unsigned sets[$];
    int unsigned reads;
    victims.delete();
    for (int i = 0; i < HELD_LINES + 1; i++) begin
      sets.push_back(fresh_set());
      victims.push_back(fresh_line(sets[i]));
      write_line(victims[i]);
    end
    idle(200);
    env.mem.aw_ready_pct = 0;
    env.mem.w_ready_pct = 0;
    foreach (victims[i]) begin
      line_words(expected_line(victims[i]), words);
      reads = 0;
      search_row("u_wbuf.u_data_ram", words, 0, row);
      while (row < 0 && reads < 4 * env.ways) begin
        read_line(fresh_line(sets[i]));
        idle(20);
        reads++;
        search_row("u_wbuf.u_data_ram", words, 0, row);
      end
    end
    idle(30);
    line_words(expected_line(victims[HELD_LINES]), words);
    find_row("u_wbuf.u_data_ram", words, 0, row);
  endtask

  function void release_memory();
    env.mem.aw_ready_pct = 100;
    env.mem.w_ready_pct = 100;
  endfunction

  // Flip the data of a held eviction, forward it to a read, then let it go to memory
  task write_back_data(int unsigned count);
    akg_axi_burst b;
    bit [39:0] victims[$];
    bit [511:0] line;
    int unsigned half;
    int row;
    int found;
    hold_evictions(victims, row);
    half = $urandom_range(1);
    flip_word("u_wbuf.u_data_ram", row, 4 * half + $urandom_range(3), count,
              $sformatf("half %0d of the last victim %010h", half, victims[HELD_LINES]));

    // A read of the victim is forwarded from the held entry
    b = line_op(0, victims[HELD_LINES], -1, 0);
    if (count == 2) env.scoreboard.expect_read_error(b, victims[HELD_LINES][39:6], 2'b01 << half);
    run_one(b);
    line = expected_line(victims[HELD_LINES]);
    for (int h = 0; h < 2; h++) begin
      if (count == 2 && h == half)
        expect_true(b.done && b.rresp[h] == RESP_SLVERR,
                    $sformatf("%s: forwarded beat %0d of %010h answered %0d, expected SLVERR", name, h, victims[HELD_LINES],
                              b.done ? b.rresp[h] : 2'bxx));
      else
        expect_true(b.done && b.rresp[h] == RESP_OKAY && b.rdata[h] == line[256*h+:256],
                    $sformatf("%s: forwarded beat %0d of %010h is wrong", name, h, victims[HELD_LINES]));
    end
    release_memory();

    // Expect clean write-backs, except a poisoned one for the uncorrectable victim
    foreach (victims[i]) begin
      wait_write_back(victims[i], found);
      if (found < 0) begin
        akg_report::fail($sformatf("%s: line %010h was never written back", name, victims[i]));
        continue;
      end
      if (count == 2 && i == HELD_LINES) begin
        expect_true(env.mem.poison.exists(victims[i][39:6]) && env.mem.poison[victims[i][39:6]],
                    $sformatf("%s: write-back of %010h had m_axi_awuser[0] low", name, victims[i]));
        b = line_op(0, victims[i], -1, 0);
        run_one(b);
        expect_true(b.done && b.rresp[0] == RESP_SLVERR && b.rresp[1] == RESP_SLVERR,
                    $sformatf("%s: read of poisoned line %010h answered %p", name, victims[i], b.rresp));
      end else begin
        expect_true(env.mem.writes[found].data == expected_line(victims[i]) && !env.mem.poison[victims[i][39:6]],
                    $sformatf("%s: write-back of %010h carried data changed in the write-back buffer", name,
                              victims[i]));
        check_line(victims[i], $sformatf("%s write-back data", name));
      end
    end
  endtask

  // Strobe errors of an eviction are ignored, since an eviction writes the whole line
  task write_back_strobes(int unsigned count);
    bit [39:0] victims[$];
    int row;
    int found;
    hold_evictions(victims, row);
    if (row < 0) return;
    check_strobe_word("u_wbuf.u_strb_ram", row, 0, '1);
    flip_word("u_wbuf.u_strb_ram", row, 0, count, $sformatf("strobes of the last victim %010h", victims[HELD_LINES]));
    release_memory();
    foreach (victims[i]) begin
      wait_write_back(victims[i], found);
      if (found < 0) akg_report::fail($sformatf("%s: line %010h was never written back", name, victims[i]));
      else
        expect_true(env.mem.writes[found].data == expected_line(victims[i]) && env.mem.writes[found].strb == '1 &&
                    !env.mem.poison[victims[i][39:6]],
                    $sformatf("%s: write-back of %010h changed by a strobe error", name, victims[i]));
      check_line(victims[i], $sformatf("%s write-back strobes", name));
    end
  endtask

  // Return the number of writes of the line with any strobe set since the given count
  function int unsigned strobed_writes(bit [39:0] addr, int unsigned since);
    strobed_writes = 0;
    for (int unsigned i = since; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line == addr[39:6] && env.mem.writes[i].strb != 0) strobed_writes++;
    for (int unsigned i = 0; i < env.mem.write_errors.size(); i++)
      if (env.mem.write_errors[i].line == addr[39:6] && env.mem.write_errors[i].strb != 0) strobed_writes++;
  endfunction

  // A full-line write-through waits in the write-back buffer behind evictions that fill the rows
  // held ahead of the W channel, which memory refuses, so neither its data row nor its strobe row
  // has been read yet. An uncorrectable word keeps it from memory and answers SLVERR.
  task write_back_through(int unsigned count);
    akg_axi_burst b;
    bit [39:0] victims[$];
    int unsigned sets[$];
    bit [39:0] addr;
    bit [511:0] old_line;
    bit [63:0] words[$];
    bit slverr;
    bit strobes;
    int unsigned reads;
    int unsigned writes;
    int unsigned errors;
    int row;
    int found;

    // Hold evictions ahead of the write-through
    for (int i = 0; i < HELD_LINES; i++) begin
      sets.push_back(fresh_set());
      victims.push_back(fresh_line(sets[i]));
      write_line(victims[i]);
    end
    idle(200);
    env.mem.aw_ready_pct = 0;
    env.mem.w_ready_pct = 0;
    foreach (victims[i]) begin
      line_words(expected_line(victims[i]), words);
      reads = 0;
      search_row("u_wbuf.u_data_ram", words, 0, row);
      while (row < 0 && reads < 4 * env.ways) begin
        read_line(fresh_line(sets[i]));
        idle(20);
        reads++;
        search_row("u_wbuf.u_data_ram", words, 0, row);
      end
      if (row < 0)
        akg_report::fail($sformatf("%s: eviction of %010h not found in the write-back buffer", name, victims[i]));
    end

    addr = fresh_line(fresh_set());
    old_line = env.mem.peek(addr[39:6]);
    env.apb.write(AKG_SLC_GMASK_OFFSET(0), 0, slverr);
    b = line_op(1, addr, -1, 0);
    if (count == 2) env.scoreboard.expect_write_refused(b);
    writes = env.mem.writes.size();
    errors = env.mem.write_errors.size();
    send(b);
    idle(60);
    line_words({b.wdata[1], b.wdata[0]}, words);
    find_row("u_wbuf.u_data_ram", words, 0, row);
    strobes = $urandom_range(1);
    if (strobes) begin
      check_strobe_word("u_wbuf.u_strb_ram", row, 0, '1);
      flip_word("u_wbuf.u_strb_ram", row, 0, count, $sformatf("strobes of write-through %010h", addr));
    end else
      flip_word("u_wbuf.u_data_ram", row, $urandom_range(7), count, $sformatf("data of write-through %010h", addr));
    release_memory();
    env.axi.wait_done(b, 50000);
    foreach (victims[i]) check_write_back(victims[i], $sformatf("%s eviction ahead of a write-through", name));
    if (count == 1) begin
      note_write(b);
      expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: write-through %010h answered %0d", name, addr, b.bresp));
      expect_true(env.mem.peek(addr[39:6]) == expected_line(addr),
                  $sformatf("%s: memory does not hold write-through %010h", name, addr));
    end else begin
      expect_true(b.done && b.bresp == RESP_SLVERR,
                  $sformatf("%s: write-through %010h answered %0d, expected SLVERR", name, addr, b.bresp));
      idle(100);

      // A blank write with every strobe clear may reach memory, but no byte may change
      expect_true(strobed_writes(addr, writes) == 0 && env.mem.peek(addr[39:6]) == old_line,
                  $sformatf("%s: uncorrectable write-through %010h reached memory", name, addr));
    end
    env.apb.write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4), slverr);
    check_line(addr, $sformatf("%s write-through", name));
  endtask

  // Find the first beat of a fetch in the line buffer and flip a word of it between the beats
  task line_buffer(int unsigned count);
    akg_axi_burst b;
    bit [39:0] addr;
    bit [511:0] whole;
    bit [63:0] words[$];
    string halves[2];
    bit [AKG_RAM_MAX_W-1:0] value;
    bit seen_first;
    bit flipped;
    int unsigned waited;
    int row;
    halves[0] = "u_mshr.u_buffer_low";
    halves[1] = "u_mshr.u_buffer_high";
    addr = fresh_line(fresh_set());
    whole = env.mem.peek(addr[39:6]);
    half_words(whole[255:0], words);
    env.mem.fixed_latency = 60;
    env.mem.r_beat_gap = 100;
    b = line_op(0, addr, -1, 0);
    if (count == 2) env.scoreboard.expect_read_error(b, addr[39:6], 2'b01);
    send(b);

    // Wait for the first beat, then find its row in either half of the buffer
    seen_first = 0;
    waited = 0;
    while (!seen_first && waited < 5000) begin
      idle(1);
      waited++;
      if (env.mem.vif.rvalid === 1'b1 && env.mem.vif.rready === 1'b1 && env.mem.vif.rlast === 1'b0 &&
          env.mem.vif.rdata === whole[255:0])
        seen_first = 1;
    end
    idle(10);
    flipped = 0;
    foreach (halves[h]) begin
      if (flipped) continue;
      search_row(halves[h], words, 0, row);
      if (row >= 0) begin
        flip_word(halves[h], row, $urandom_range(3), count, $sformatf("first beat of fetch %010h", addr));
        flipped = 1;
      end
    end
    if (!flipped) akg_report::fail($sformatf("%s: first beat of line %010h not found in the line buffer", name, addr));
    env.axi.wait_done(b, 50000);
    env.mem.fixed_latency = 0;
    env.mem.r_beat_gap = 0;
    if (!b.done) begin
      akg_report::fail($sformatf("%s: fetch of %010h never completed", name, addr));
      return;
    end
    if (count == 1) begin
      expect_true(b.rresp[0] == RESP_OKAY && b.rresp[1] == RESP_OKAY && {b.rdata[1], b.rdata[0]} == whole,
                  $sformatf("%s: fetch of %010h returned data changed in the line buffer", name, addr));
      check_line(addr, $sformatf("%s line buffer, cached copy", name));
      return;
    end

    // The filled half reads SLVERR until the retire drops the line, then memory's copy returns
    expect_true(b.rresp[0] == RESP_SLVERR && b.rresp[1] == RESP_OKAY && b.rdata[1] == whole[511:256],
                $sformatf("%s: fetch of %010h answered %p, expected SLVERR on beat 0 only", name, addr, b.rresp));
    env.scoreboard.may_fail[addr[39:6]] = 2'b01;
    read_line(addr);
    idle(300);
    env.scoreboard.may_fail.delete(addr[39:6]);
    check_line(addr, $sformatf("%s line buffer, after the retire", name));
  endtask

  virtual task body();
    for (int unsigned count = 1; count <= 2; count++) begin
      akg_report::info($sformatf("%s: %s errors", name, count == 1 ? "single-bit" : "double-bit"));
      read_buffer(1, count);
      read_buffer(0, count);
      write_buffer(count);
      write_buffer_through(count);
      write_back_data(count);
      write_back_strobes(count);
      write_back_through(count);
      line_buffer(count);
    end
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Partial and full write-throughs to a line that memory holds poisoned
class akg_test_poison_write_through extends akg_error_test;
  function new(akg_env env);
    super.new(env);
    name = "poison_write_through";
  endfunction

  task expect_poison(bit [39:0] addr, bit value, string what);
    expect_true(env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]] == value,
                $sformatf("%s: line %010h %s poisoned in memory after %s", name, addr, value ? "not" : "still", what));
  endtask

  task expect_read(bit [39:0] addr, bit [1:0] resp, string what);
    akg_axi_burst b;
    b = line_op(0, addr, -1, 0);
    run_one(b);
    expect_true(b.done && b.rresp[0] == resp && b.rresp[1] == resp,
                $sformatf("%s: read of %010h %s answered %p, expected %0d on both beats", name, addr, what, b.rresp,
                          resp));
  endtask

  virtual task body();
    akg_axi_burst b;
    bit [39:0] addr;
    bit slverr;
    for (int round = 0; round < 4; round++) begin
      addr = fresh_line(fresh_set());
      env.mem.poison[addr[39:6]] = 1;
      akg_report::info($sformatf("%s: line %010h poisoned in memory", name, addr));

      // Write through with partition 0's mask empty
      env.apb.write(AKG_SLC_GMASK_OFFSET(0), 0, slverr);
      b = make(1, addr + 40'($urandom_range(1) * 32), 0, 5, BURST_INCR, -1, 0);
      if ($urandom_range(1)) b.wstrb[0][$urandom_range(31)] = 0;
      run_one(b);
      expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: partial write of %010h answered %0d", name, addr,
                                                             b.bresp));
      note_write(b);
      expect_poison(addr, 1, "a partial write");
      expect_read(addr, RESP_SLVERR, "after a partial write");

      // A full-line write clears the poison, by write-through or, in later rounds, by eviction
      if (round < 2) begin
        b = line_op(1, addr, -1, 0);
        run_one(b);
        note_write(b);
        expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: full write of %010h answered %0d", name, addr,
                                                               b.bresp));
        env.apb.write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4), slverr);
      end else begin
        env.apb.write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4), slverr);
        b = line_op(1, addr, -1, 0);
        run_one(b);
        note_write(b);
        expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: full write of %010h answered %0d", name, addr,
                                                               b.bresp));
        evict_set(env.set_of(addr));
        check_write_back(addr, name);
      end
      expect_poison(addr, 0, "a full-line write");
      check_line(addr, $sformatf("%s round %0d", name, round));
    end
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

`include "errors/akg_error_log_tests.svh"

// Return the error test of the given name, or null
function automatic akg_test akg_create_error_test(string name, akg_env env);
  akg_test_flip_data_single flip_data_single;
  akg_test_flip_data_double flip_data_double;
  akg_test_flip_tag_one_copy flip_tag_one_copy;
  akg_test_flip_buffers flip_buffers;
  akg_test_poison_write_through poison_write_through;
  case (name)
    "flip_data_single": begin flip_data_single = new(env); return flip_data_single; end
    "flip_data_double": begin flip_data_double = new(env); return flip_data_double; end
    "flip_tag_one_copy": begin flip_tag_one_copy = new(env); return flip_tag_one_copy; end
    "flip_buffers": begin flip_buffers = new(env); return flip_buffers; end
    "poison_write_through": begin poison_write_through = new(env); return poison_write_through; end
    default: return akg_create_error_log_test(name, env);
  endcase
endfunction
