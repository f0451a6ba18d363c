// Data integrity around retires

class akg_integrity_test extends akg_test_full_write_flip;
  localparam string WDB_RAM = "u_front.u_write.u_wdb";

  // Flips of data rows, kept so that a row left bad in an empty way can be restored
  string flip_ram[$];
  int flip_row[$];
  int unsigned flip_bits[$][$];
  bit [AKG_RAM_MAX_W-1:0] flip_value[$];

  // Start of the window in which memory's refusals count as writes of a line
  longint unsigned since_cycle;

  function new(akg_env env);
    super.new(env);
  endfunction

  function int unsigned writes_of(bit [39:0] addr, int unsigned since);
    writes_of = 0;
    for (int unsigned i = since; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line == addr[39:6]) writes_of++;
    for (int unsigned i = 0; i < env.mem.write_errors.size(); i++)
      if (env.mem.write_errors[i].line == addr[39:6] && env.mem.write_errors[i].cycle >= since_cycle) writes_of++;
  endfunction

  function int unsigned addresses_of(bit [39:0] addr, int unsigned since);
    addresses_of = 0;
    for (int unsigned i = since; i < aw_line.size(); i++)
      if (aw_line[i] == addr[39:6]) addresses_of++;
  endfunction

  // Print memory's writes of a line with their strobes and poison
  function void show_writes(bit [39:0] addr, int unsigned since_aw, int unsigned since_write, string what);
    bit poisoned[$];
    int unsigned k;
    for (int unsigned i = since_aw; i < aw_line.size(); i++)
      if (aw_line[i] == addr[39:6]) poisoned.push_back(aw_poison[i]);
    k = 0;
    for (int unsigned i = since_write; i < env.mem.writes.size(); i++) begin
      if (env.mem.writes[i].line != addr[39:6]) continue;
      akg_report::info($sformatf("%s: memory took %010h at cycle %0d, strobes %016h, poison %0d, %s memory's copy", what,
                                 addr, env.mem.writes[i].cycle, env.mem.writes[i].strb,
                                 k < poisoned.size() ? poisoned[k] : 0,
                                 env.mem.writes[i].data == akg_initial_line(addr[39:6]) ? "same as" : "unlike"));
      k++;
    end
  endfunction

  // Break two bits of one word of a data row and remember the flip
  task break_data_row(int unsigned half, int unsigned set, int unsigned way, string what);
    flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, what);
    flip_ram.push_back(last_ram);
    flip_row.push_back(last_row);
    flip_bits.push_back(last_bits);
    flip_value.push_back(last_flipped);
  endtask

  // Undo every remembered data row flip whose row still holds the flipped value
  task restore_rows();
    akg_ram_access model;
    bit [AKG_RAM_MAX_W-1:0] value;
    int unsigned restored;
    restored = 0;
    foreach (flip_row[i]) begin
      model = ram(flip_ram[i]);
      if (model == null) continue;
      model.peek(flip_row[i], value);
      if (value != flip_value[i]) continue;
      for (int unsigned k = 0; k < flip_bits[i].size(); k++) model.flip_bit(flip_row[i], flip_bits[i][k]);
      restored++;
    end
    akg_report::info($sformatf("%s: %0d of %0d broken rows restored", name, restored, flip_row.size()));
    flip_ram.delete();
    flip_row.delete();
    flip_bits.delete();
    flip_value.delete();
  endtask

  // Writes whose write data buffer rows are to be broken, and whether each was found
  akg_axi_burst watched[$];
  bit watched_found[$];

  // Break the write data buffer row of every watched write as soon as its data is there, until
  // the given number of writes is found. The words searched for are the strobed half of a
  // one-beat write or the whole line of a two-beat one. One process does every search, because
  // the RAM probe serves one access at a time, and it searches at the falling edge, because a
  // flip at the rising edge can meet the row's own write.
  task break_watched(int unsigned count);
    bit [63:0] words[$];
    int unsigned first;
    int unsigned word;
    int unsigned waited;
    int unsigned found;
    int row;
    found = 0;
    waited = 0;
    while (found < count && waited < 400) begin
      foreach (watched[i]) begin
        if (watched_found[i]) continue;
        if (watched[i].beats() == 2) begin
          line_words({watched[i].wdata[1], watched[i].wdata[0]}, words);
          first = 0;
        end else begin
          half_words(watched[i].wdata[0], words);
          first = 4 * watched[i].addr[5];
        end
        search_row(WDB_RAM, words, first, row);
        if (row < 0) continue;
        word = $urandom_range(4);
        word = word == 4 ? 8 : first + word;
        flip_word(WDB_RAM, row, word, 2, $sformatf("%s word %0d of %s", word == 8 ? "strobe" : "data", word,
                                                  watched[i].describe()));
        watched_found[i] = 1;
        found++;
      end
      @(negedge env.mem.vif.clk);
      waited++;
    end
  endtask

  function void watch(akg_axi_burst b);
    watched.push_back(b);
    watched_found.push_back(0);
  endfunction

  // Read the error counts and the capture, then clear the log
  task take_log(output int unsigned counts[16], output bit [31:0] status, output bit [39:0] addr);
    bit [31:0] low;
    bit [31:0] high;
    idle(5);
    reg_read(ERR_STATUS, status);
    reg_read(ERR_ADDR_LO, low);
    reg_read(ERR_ADDR_HI, high);
    read_counts(counts);
    addr = {high[7:0], low};
    clear_log();
  endtask
endclass

// Writes with bad buffered data to a clean line whose retire waits

class akg_test_retire_bad_writes extends akg_integrity_test;
  function new(akg_env env);
    super.new(env);
    name = "retire_bad_writes";
  endfunction

  // One write of the line: the other half than the bad one, or the whole line
  function akg_axi_burst bad_write(bit [39:0] addr, int unsigned bad_half, bit whole);
    akg_axi_burst b;
    if (whole) b = line_op(1, addr, -1, 0);
    else b = make(1, {addr[39:6], 6'd0} + 40'(32 * (1 - bad_half)), 0, 5, BURST_INCR, -1, 0);
    env.scoreboard.expect_write_refused(b);
    return b;
  endfunction

  // A read that finds a double-bit error in a clean line, then writes with bad buffer rows that
  // start the given number of cycles after it. With no array error the round is a control.
  task round(int unsigned spacing, int unsigned kind, bit array_error);
    akg_axi_burst read;
    akg_axi_burst writes[$];
    bit [39:0] addr;
    bit [31:0] status;
    bit [39:0] captured;
    int unsigned counts[16];
    int unsigned set;
    int unsigned half;
    int unsigned since_aw;
    int unsigned since_write;
    longint unsigned read_cycle;
    longint unsigned committed;
    int way;
    string what;

    set = fresh_set();
    addr = fresh_line(set);
    half = $urandom_range(1);
    case (kind)
      0: what = "half write";
      1: what = "line write";
      default: what = "half and line writes";
    endcase
    what = $sformatf("%s: %s %0d cycles after the read%s", name, what, spacing, array_error ? "" : ", control");

    // Bring the line in clean
    read_line(addr);
    idle(50);
    find_way(addr, way);
    if (way < 0) return;
    clear_log();
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_cycle = env.sys.cycle;

    // Break one half and read the line, which raises a retire
    if (array_error) break_data_row(half, set, way, $sformatf("half %0d of %010h", half, addr));
    read = line_op(0, addr, -1, 0);
    if (array_error) env.scoreboard.expect_read_error(read, addr[39:6], 2'b01 << half);
    env.scoreboard.may_fail[addr[39:6]] = 2'b01 << half;
    send(read);
    while (read.addr_cycle == 0) idle(1);
    read_cycle = read.addr_cycle;

    // Send the writes at the spacing, the second one half the spacing later
    idle(spacing);
    watched.delete();
    watched_found.delete();
    writes.push_back(bad_write(addr, half, kind == 1));
    watch(writes[0]);
    send(writes[0]);
    fork
      break_watched(kind == 2 ? 2 : 1);
      if (kind == 2) begin
        idle(spacing / 2);
        writes.push_back(bad_write(addr, half, 1));
        watch(writes[1]);
        send(writes[1]);
      end
    join
    foreach (writes[i])
      expect_true(watched_found[i], $sformatf("%s: data of %s not found in the write data buffer", what,
                                              writes[i].describe()));

    // Every write is refused, and the read fails on the bad half only
    env.axi.wait_done(read, 20000);
    foreach (writes[i]) env.axi.wait_done(writes[i], 20000);
    if (array_error)
      expect_true(read.done && read.rresp[half] == RESP_SLVERR && read.rresp[1-half] == RESP_OKAY,
                  $sformatf("%s: read of %010h answered %p, expected SLVERR on beat %0d only", what, addr, read.rresp,
                            half));
    foreach (writes[i]) begin
      expect_true(writes[i].done && writes[i].bresp == RESP_SLVERR,
                  $sformatf("%s: %s answered %0d, expected SLVERR", what, writes[i].describe(), writes[i].bresp));
      committed = akg_commit_log::find(addr[39:6], writes[i].addr_cycle, writes[i].done_cycle);
      akg_report::info($sformatf("%s: write %0d committed %0d cycles after the read's address", what, i,
                                 committed == 0 ? -1 : longint'(committed - read_cycle)));
    end

    // Let the retire commit, then restore the array row so that a line left cached would hit
    idle(300);
    restore_rows();
    env.scoreboard.may_fail.delete(addr[39:6]);

    // Later reads return memory's copy, and memory never takes the line
    check_line(addr, what);
    evict_set(set);
    idle(300);
    expect_true(writes_of(addr, since_write) == 0 && addresses_of(addr, since_aw) == 0,
                $sformatf("%s: memory took %0d writes and %0d addresses of %010h, expected none", what,
                          writes_of(addr, since_write), addresses_of(addr, since_aw), addr));
    show_writes(addr, since_aw, since_write, what);
    check_line(addr, what);

    // One DATA_UE for the read and one WDB_UE for each write, and FILL only for a line that
    // memory holds poisoned, which the write checks above have reported
    take_log(counts, status, captured);
    expect_true(counts[WDB_UE] == writes.size(),
                $sformatf("%s: WDB_UE counted %0d, expected %0d", what, counts[WDB_UE], writes.size()));
    if (array_error)
      expect_true(counts[DATA_UE] >= 1 && status[8] && status[3:0] == DATA_UE && captured == set_way_field(set, way),
                  $sformatf("%s: DATA_UE counted %0d, capture %08h at %010h, expected DATA_UE at %010h", what,
                            counts[DATA_UE], status, captured, set_way_field(set, way)));
    else expect_true(counts[DATA_UE] == 0, $sformatf("%s: DATA_UE counted %0d in a control round", what, counts[DATA_UE]));
    for (int c = 1; c < 16; c++)
      if (c != WDB_UE && c != DATA_UE && !(c == FILL && env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]]))
        expect_true(counts[c] == 0, $sformatf("%s: class %0d counted %0d, expected none", what, c, counts[c]));
    restore_last();
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();
    for (int unsigned kind = 0; kind < 3; kind++) round(5, kind, 0);
    for (int unsigned spacing = 0; spacing <= 20; spacing++)
      for (int unsigned kind = 0; kind < 3; kind++) round(spacing, kind, 1);
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Reads of many failing rows in different sets, back to back

class akg_test_retire_overflow extends akg_integrity_test;
  localparam int unsigned LINES = 48;

  function new(akg_env env);
    super.new(env);
    name = "retire_overflow";
  endfunction

  // Break one half of each of 48 clean lines in different sets and read them all at once from
  // the given number of IDs
  task pass(int unsigned ids, string what);
    akg_axi_burst reads[$];
    bit [39:0] lines[$];
    bit [39:0] fields[$];
    int unsigned sets[$];
    int unsigned halves[$];
    bit [31:0] status;
    bit [39:0] captured;
    int unsigned counts[16];
    int unsigned since_fetch;
    int unsigned since_write;
    int unsigned since_aw;
    int unsigned retired;
    bit known;
    int way;

    // Bring the lines in clean
    for (int unsigned i = 0; i < LINES; i++) begin
      sets.push_back(fresh_set());
      lines.push_back(fresh_line(sets[i]));
      send(line_op(0, lines[i], -1, 0));
    end
    env.drain();
    idle(100);
    since_write = env.mem.writes.size();
    since_aw = aw_line.size();
    since_cycle = env.sys.cycle;

    // Break one half of every line's row
    foreach (lines[i]) begin
      find_way(lines[i], way);
      if (way < 0) return;
      halves.push_back($urandom_range(1));
      fields.push_back(set_way_field(sets[i], way));
      break_data_row(halves[i], sets[i], way, $sformatf("half %0d of %010h", halves[i], lines[i]));
      env.scoreboard.uncorrectable[lines[i][39:6]] = 2'b01 << halves[i];
    end
    clear_log();
    akg_report::info($sformatf("%s: %0d lines broken, reading them from %0d IDs", what, LINES, ids));

    // Read every line once, back to back
    since_fetch = env.mem.fetches.size();
    foreach (lines[i]) begin
      reads.push_back(line_op(0, lines[i], ids == 0 ? -1 : int'(8'h70 + i % ids), 0));
      send(reads[i]);
    end
    foreach (reads[i]) env.axi.wait_done(reads[i], 50000);
    foreach (reads[i])
      expect_true(reads[i].done && reads[i].rresp[halves[i]] == RESP_SLVERR && reads[i].rresp[1-halves[i]] == RESP_OKAY,
                  $sformatf("%s: read of %010h answered %p, expected SLVERR on beat %0d only", what, lines[i],
                            reads[i].rresp, halves[i]));

    // Let the monitor hand the reads over, then let the retires drain and mend the empty rows
    idle(1);
    foreach (lines[i]) env.scoreboard.uncorrectable.delete(lines[i][39:6]);
    idle(1000);
    restore_rows();

    // A DATA_UE for every read, and possibly one more per row from the patrol scrubber
    take_log(counts, status, captured);
    known = 0;
    foreach (fields[i]) if (captured == fields[i]) known = 1;
    akg_report::info($sformatf("%s: DATA_UE counted %0d for %0d reads", what, counts[DATA_UE], LINES));
    expect_true(counts[DATA_UE] >= LINES && counts[DATA_UE] <= 2 * LINES,
                $sformatf("%s: DATA_UE counted %0d, expected %0d to %0d", what, counts[DATA_UE], LINES, 2 * LINES));
    expect_true(status[8] && status[3:0] == DATA_UE && known,
                $sformatf("%s: capture %08h at %010h, expected DATA_UE of one of the lines", what, status, captured));
    for (int c = 1; c < 16; c++)
      if (c != DATA_UE) expect_true(counts[c] == 0, $sformatf("%s: class %0d counted %0d, expected none", what, c, counts[c]));

    // Every line was retired, so each read misses and fetches memory's copy
    retired = 0;
    foreach (lines[i]) begin
      since_fetch = env.mem.fetches.size();
      check_line(lines[i], what);
      if (fetch_count(lines[i], since_fetch) == 1) retired++;
      else akg_report::fail($sformatf("%s: line %010h still cached after its failed read", what, lines[i]));
    end
    akg_report::info($sformatf("%s: %0d of %0d lines retired", what, retired, LINES));

    // Clean lines leave without a write-back
    foreach (lines[i])
      expect_true(writes_of(lines[i], since_write) == 0 && addresses_of(lines[i], since_aw) == 0,
                  $sformatf("%s: memory took a write of clean line %010h", what, lines[i]));
    clear_log();
  endtask

  virtual task body();
    bit present;
    bit slverr;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();

    // Stop the patrol scrubber, which may otherwise retire a broken line before its read does, and
    // the read then misses with OKAY
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL(0, AKG_SLC_SCRUB_INTERVAL_MIN), slverr);
    pass(4, $sformatf("%s four IDs", name));
    pass(16, $sformatf("%s sixteen IDs", name));
    pass(0, $sformatf("%s random IDs", name));
    env.apb.write(AKG_SLC_SCRUB_CTRL_OFFSET, AKG_SLC_SCRUB_CTRL_RESET, slverr);
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Accesses to a line that is valid in its way and also held in the failed-line table

class akg_test_failed_line_resident extends akg_integrity_test;
  function new(akg_env env);
    super.new(env);
    name = "failed_line_resident";
  endfunction

  task zero_counters();
    reg_write(AKG_SLC_CNT_HIT_OFFSET(0), 0);
    reg_write(AKG_SLC_CNT_MISS_OFFSET(0), 0);
  endtask

  task expect_counts(int unsigned hits, int unsigned misses, string what);
    bit [31:0] hit;
    bit [31:0] miss;
    idle(8);
    reg_read(AKG_SLC_CNT_HIT_OFFSET(0), hit);
    reg_read(AKG_SLC_CNT_MISS_OFFSET(0), miss);
    expect_true(hit == hits && miss == misses, $sformatf("%s: HIT0 %0d MISS0 %0d, expected %0d and %0d", what, hit, miss,
                                                         hits, misses));
  endtask

  // Clean one line by range and wait for MAINT_STATUS.DONE
  task clean_line(bit [39:0] addr, string what);
    bit [31:0] status;
    int unsigned waited;
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, addr[31:0]);
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(addr[39:32]));
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, 1);
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0));
    waited = 0;
    do begin
      idle(20);
      waited += 20;
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
    end while (!status[AKG_SLC_MAINT_STATUS_DONE_SHIFT] && waited < 20000);
    expect_true(status[AKG_SLC_MAINT_STATUS_DONE_SHIFT], $sformatf("%s: clean of %010h still busy", what, addr));
  endtask

  // Find the table entry that holds a line, or -1
  task flt_entry(bit [39:0] addr, output int entry);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    entry = -1;
    reg_read(FLT_STATUS, status);
    for (int i = 0; i < 4; i++) begin
      if (!status[i]) continue;
      reg_read(FLT_LINE0_LO + 12'(8 * i), low);
      reg_read(FLT_LINE0_LO + 12'(8 * i + 4), high);
      if ({high[7:0], low} == line_of(addr)) entry = i;
    end
  endtask

  // A dirty line whose clean memory refuses twice stays in its way, clean, and enters the table.
  // Reads and writes of it are then answered SLVERR without a fetch and counted as misses, with
  // the tag, the replacement state and the log left alone. After the entry is cleared the cached
  // copy is read again, counted as a hit, and its tag repaired.
  task round(bit whole_write);
    akg_axi_burst read;
    akg_axi_burst write;
    bit [39:0] addr;
    bit [31:0] status;
    akg_ram_access tags;
    akg_ram_access state;
    bit [AKG_RAM_MAX_W-1:0] tag_before;
    bit [AKG_RAM_MAX_W-1:0] tag_flipped;
    bit [AKG_RAM_MAX_W-1:0] tag_after;
    bit [AKG_RAM_MAX_W-1:0] state_before;
    bit [AKG_RAM_MAX_W-1:0] state_after;
    int unsigned since_fetch;
    int unsigned since_write;
    int entry;
    int way;
    string what;
    addr = fresh_line(fresh_set());
    what = $sformatf("%s: line %010h, %s write", name, addr, whole_write ? "whole-line" : "partial");
    akg_report::info(what);

    // Leave the line dirty and make memory refuse its write-back twice
    write_line(addr);
    idle(50);
    env.mem.b_error_line[addr[39:6]] = RESP_SLVERR;
    env.mem.b_error_times[addr[39:6]] = 2;
    clear_log();
    since_write = env.mem.writes.size();
    clean_line(addr, what);
    flt_entry(addr, entry);
    expect_true(entry >= 0, $sformatf("%s: line not in the failed-line table after its clean failed twice", what));
    if (entry < 0) return;
    expect_log(WBACK, line_of(addr), 1, 1, what);

    // Flip a bit of the way's first tag copy and keep the set's replacement state, neither of
    // which an access answered from the table may touch
    find_way(addr, way);
    if (way < 0) return;
    tags = ram(tag_ram(way));
    state = ram("u_repl.u_state_ram");
    if (tags == null || state == null) return;
    tags.peek(env.set_of(addr), tag_before);
    tags.flip_bit(env.set_of(addr), $urandom_range(tag_entry_width() - 1));
    tags.peek(env.set_of(addr), tag_flipped);
    state.peek(env.set_of(addr), state_before);

    // Read and write the line while it is in the table
    zero_counters();
    since_fetch = env.mem.fetches.size();
    read = line_op(0, addr, -1, 0);
    env.scoreboard.expect_read_error(read, addr[39:6], 2'b11);
    run_one(read);
    expect_true(read.done && read.rresp[0] == RESP_SLVERR && read.rresp[1] == RESP_SLVERR,
                $sformatf("%s: read while in the table answered %p, expected SLVERR", what, read.rresp));
    write = whole_write ? line_op(1, addr, -1, 0) : make(1, addr + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, -1, 0);
    env.scoreboard.expect_write_refused(write);
    run_one(write);
    expect_true(write.done && write.bresp == RESP_SLVERR,
                $sformatf("%s: write while in the table answered %0d, expected SLVERR", what, write.bresp));
    expect_true(fetch_count(addr, since_fetch) == 0, $sformatf("%s: line fetched while in the table", what));
    expect_counts(0, 2, what);
    tags.peek(env.set_of(addr), tag_after);
    state.peek(env.set_of(addr), state_after);
    expect_true(tag_after == tag_flipped, $sformatf("%s: tag entry repaired by an access answered from the table", what));
    expect_true(state_after == state_before,
                $sformatf("%s: replacement state %0h changed to %0h by accesses answered from the table", what,
                          state_before, state_after));
    expect_quiet(what);

    // Clear the entry, and the clean copy in the way answers again and repairs its tag
    reg_write(FLT_CLEAR, 32'h1 << entry);
    reg_read(FLT_STATUS, status);
    expect_true(!status[entry], $sformatf("%s: FLT_STATUS %08h after the clear of entry %0d", what, status, entry));
    zero_counters();
    since_fetch = env.mem.fetches.size();
    check_line(addr, what);
    expect_true(fetch_count(addr, since_fetch) == 0, $sformatf("%s: line fetched after the clear", what));
    expect_counts(1, 0, what);
    expect_log(TAG_CE, set_way_field(env.set_of(addr), way), 1, 1, what);
    idle(10);
    tags.peek(env.set_of(addr), tag_after);
    expect_true(tag_after == tag_before, $sformatf("%s: tag entry not repaired by the hit after the clear", what));

    // Evicting the clean copy writes nothing
    env.mem.b_error_line.delete(addr[39:6]);
    env.mem.b_error_times.delete(addr[39:6]);
    since_write = env.mem.writes.size();
    since_cycle = env.sys.cycle;
    evict_set(env.set_of(addr));
    idle(300);
    expect_true(writes_of(addr, since_write) == 0, $sformatf("%s: the clean copy was written back", what));
    clear_log();
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();
    round(0);
    round(1);
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// The B of a write against the commit of its line operation, with and without replays

class akg_test_write_commit_b extends akg_integrity_test;
  int unsigned replayed = 0;
  int unsigned writes_seen = 0;
  int min_gap = 1;

  // Cycles of the last R beat of each fetch, by manager ID
  longint unsigned last_beat[$];
  bit [5:0] last_beat_id[$];

  function new(akg_env env);
    super.new(env);
    name = "write_commit_b";
  endfunction

  task watch_beats();
    fork
      forever begin
        @(negedge env.mem.vif.clk);
        if (env.mem.vif.rst_n !== 1'b1) continue;
        if (env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast) begin
          last_beat.push_back(env.mem.vif.cycle);
          last_beat_id.push_back(env.mem.vif.rid);
        end
      end
    join_none
  endtask

  // Return the cycle of the last beat of the first fetch of a line after the given cycle, or 0
  function longint unsigned fill_cycle(bit [39:0] addr, longint unsigned after);
    foreach (fetch_line[i]) begin
      if (fetch_line[i] != addr[39:6] || fetch_cycle[i] < after) continue;
      foreach (last_beat[k]) if (last_beat_id[k] == fetch_id[i] && last_beat[k] > fetch_cycle[i]) return last_beat[k];
      return 0;
    end
    return 0;
  endfunction

  // Check that the B of a one-line write came after the last commit of its line op, and count
  // the replays of that op
  function void check_b(akg_axi_burst w, string what);
    longint unsigned committed;
    int unsigned replays;
    committed = akg_commit_log::find_last(w.addr[39:6], w.data_cycle, w.done_cycle);
    replays = akg_commit_log::replays(w.addr[39:6], w.data_cycle, w.done_cycle);
    writes_seen++;
    if (replays != 0) replayed++;
    if (committed == 0) begin
      akg_report::fail($sformatf("%s: no commit of %s before its B", what, w.describe()));
      return;
    end
    expect_true(longint'(w.done_cycle) - longint'(committed) >= min_gap,
                $sformatf("%s: B of %s %0d cycles after its last commit, after %0d replays", what, w.describe(),
                          longint'(w.done_cycle) - longint'(committed), replays));
    akg_report::debug($sformatf("%s: B %0d cycles after the commit, %0d replays", what, w.done_cycle - committed,
                                replays));
  endfunction

  // A read of a line and a write of it the given number of cycles later, from other IDs. A read
  // miss allocates the line, so a write right behind it replays.
  task pair(bit resident, bit whole, int unsigned gap);
    akg_axi_burst read;
    akg_axi_burst write;
    bit [39:0] addr;
    longint unsigned filled;
    string what;
    addr = fresh_line(fresh_set());
    what = $sformatf("%s: %s, %s write %0d cycles after the read", name, resident ? "hit" : "miss",
                     whole ? "whole-line" : "partial", gap);
    if (resident) begin
      read_line(addr);
      idle(30);
    end
    read = line_op(0, addr, 8'h21, 0);
    write = whole ? line_op(1, addr, 8'h22, 0) : make(1, addr + 40'(32 * $urandom_range(1)), 0, 4, BURST_INCR, 8'h22, 0);
    note_write(write);
    send(read);
    idle(gap);
    send(write);
    env.axi.wait_done(read, 5000);
    env.axi.wait_done(write, 5000);
    expect_true(write.done && write.bresp == RESP_OKAY, $sformatf("%s: write answered %0d", what, write.bresp));
    if (write.done) check_b(write, what);

    // A write that allocates or merges into the read's miss completes when the fill applies it
    if (!resident && write.done) begin
      filled = fill_cycle(addr, read.addr_cycle);
      expect_true(filled != 0 && write.done_cycle > filled,
                  $sformatf("%s: B of %s at cycle %0d, fill data in at %0d", what, write.describe(), write.done_cycle,
                            filled));
    end
  endtask

  // A write miss and a write hit of one ID: the hit's B waits behind the miss's
  task same_id(bit whole);
    akg_axi_burst miss;
    akg_axi_burst hit;
    bit [39:0] cached;
    string what;
    what = $sformatf("%s: %s write hit behind a write miss of its ID", name, whole ? "whole-line" : "partial");
    cached = fresh_line(fresh_set());
    read_line(cached);
    idle(30);
    miss = make(1, fresh_line(fresh_set()), 0, 4, BURST_INCR, 8'h23, 0);
    hit = whole ? line_op(1, cached, 8'h23, 0) : make(1, cached, 0, 4, BURST_INCR, 8'h23, 0);
    note_write(miss);
    note_write(hit);
    send(miss);
    send(hit);
    env.axi.wait_done(miss, 5000);
    env.axi.wait_done(hit, 5000);
    expect_true(miss.done && hit.done && hit.done_cycle > miss.done_cycle,
                $sformatf("%s: B of the hit at cycle %0d, of the miss at %0d", what, hit.done_cycle, miss.done_cycle));
    if (hit.done) check_b(hit, what);
    if (miss.done) check_b(miss, what);
  endtask

  virtual task body();
    watch_memory();
    watch_beats();
    env.mem.fixed_latency = 40;
    for (int unsigned gap = 0; gap <= 6; gap++)
      for (int unsigned kind = 0; kind < 4; kind++) pair(kind[1], kind[0], gap);
    same_id(0);
    same_id(1);
    env.mem.fixed_latency = 0;
    akg_report::info($sformatf("%s: %0d of %0d writes replayed before their commit", name, replayed, writes_seen));
    expect_true(replayed != 0, $sformatf("%s: no write replayed", name));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_integrity_test(string name, akg_env env);
  akg_test_retire_bad_writes retire_bad_writes;
  akg_test_retire_overflow retire_overflow;
  akg_test_failed_line_resident failed_line_resident;
  akg_test_write_commit_b write_commit_b;
  case (name)
    "retire_bad_writes": begin retire_bad_writes = new(env); return retire_bad_writes; end
    "retire_overflow": begin retire_overflow = new(env); return retire_overflow; end
    "failed_line_resident": begin failed_line_resident = new(env); return failed_line_resident; end
    "write_commit_b": begin write_commit_b = new(env); return write_commit_b; end
    default: return null;
  endcase
endfunction
