// Partial-word merges into a fill without a fetch

class akg_test_full_write_partial_merge extends akg_test_full_write_flip;
  akg_repl_model model;

  // Rounds whose later write merged into the pending fill
  int unsigned reached = 0;
  int unsigned rounds = 0;


  function new(akg_env env);
    super.new(env);
    name = "full_write_partial_merge";
    model = new(env.ways, env.sets, env.mshrs, env.wbufs, env.parts);
    model.mem = env.mem;
    model.keep_log = 1;
    akg_repl_model::current = null;
  endfunction

  // Pick a set whose next two sets are free and in the same 4 KB page
  function int unsigned fresh_triple();
    int unsigned set;
    do set = $urandom_range(env.sets - 3);
    while (set % 64 > 61 || used_set.exists(set) || used_set.exists(set + 1) || used_set.exists(set + 2));
    for (int unsigned k = 0; k < 3; k++) used_set[set + k] = 1;
    return set;
  endfunction

  task clear_counters();
    for (int unsigned p = 0; p < 2; p++) begin
      reg_write(AKG_SLC_CNT_HIT_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_MISS_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_EVICT_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_WBACK_OFFSET(p), 0);
    end
  endtask

  // Compare the counters of partitions 0 and 1 with the expected HIT, MISS, EVICT and WBACK
  task check_counters(int unsigned expected[2][4], string what);
    bit [31:0] value[4];
    string names[4] = '{"HIT", "MISS", "EVICT", "WBACK"};
    for (int unsigned p = 0; p < 2; p++) begin
      reg_read(AKG_SLC_CNT_HIT_OFFSET(p), value[0]);
      reg_read(AKG_SLC_CNT_MISS_OFFSET(p), value[1]);
      reg_read(AKG_SLC_CNT_EVICT_OFFSET(p), value[2]);
      reg_read(AKG_SLC_CNT_WBACK_OFFSET(p), value[3]);
      for (int unsigned k = 0; k < 4; k++)
        expect_true(value[k] == expected[p][k], $sformatf("%s: %s%0d reads %0d, expected %0d", what, names[k], p,
                                                          value[k], expected[p][k]));
    end
  endtask

  // Strobes of the late write within its half. Kinds: 0 control and 1 part of one word,
  // 2 whole words only, 3 one whole word and part of another.
  function bit [31:0] late_strobes(int unsigned kind);
    int unsigned word;
    int unsigned other;
    int unsigned low;
    int unsigned high;
    bit [31:0] strobes;
    word = $urandom_range(3);
    do other = $urandom_range(3); while (other == word);
    low = $urandom_range(6);
    high = $urandom_range(low == 0 ? 6 : 7, low);
    strobes = 0;
    case (kind)
      2: begin
        strobes[8*word+:8] = 8'hFF;
        if ($urandom_range(1)) strobes[8*other+:8] = 8'hFF;
      end
      3: begin
        strobes[8*word+:8] = 8'hFF;
        for (int unsigned k = low; k <= high; k++) strobes[8*other+k] = 1;
      end
      default: for (int unsigned k = low; k <= high; k++) strobes[8*word+k] = 1;
    endcase
    return strobes;
  endfunction

  function int unsigned memory_writes(bit [39:0] addr, int unsigned since);
    memory_writes = 0;
    for (int unsigned i = since; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line == addr[39:6]) memory_writes++;
  endfunction

  function int unsigned poisoned_writes(bit [39:0] addr, int unsigned since);
    poisoned_writes = 0;
    for (int unsigned i = since; i < aw_line.size(); i++)
      if (aw_line[i] == addr[39:6] && aw_poison[i]) poisoned_writes++;
  endfunction

  // Expect memory to have taken the line once without poison, every strobed byte as the applied
  // writes left it, and to hold the whole line as the reads saw it
  function void check_good_words(bit [39:0] addr, int unsigned since_aw, int unsigned since_write, string what);
    bit [511:0] line;
    int unsigned count;
    line = expected_line(addr);
    count = memory_writes(addr, since_write);
    expect_true(count == 1 && poisoned_writes(addr, since_aw) == 0,
                $sformatf("%s: line %010h written %0d times, %0d poisoned, expected one write without poison", what,
                          addr, count, poisoned_writes(addr, since_aw)));
    for (int unsigned i = since_write; i < env.mem.writes.size(); i++) begin
      if (env.mem.writes[i].line != addr[39:6]) continue;
      akg_report::info($sformatf("%s: memory took %010h with strobes %016h", what, addr, env.mem.writes[i].strb));
      if (poisoned_writes(addr, since_aw) != 0) continue;
      for (int unsigned k = 0; k < 64; k++)
        if (env.mem.writes[i].strb[k] && env.mem.writes[i].data[8*k+:8] != line[8*k+:8]) begin
          akg_report::fail($sformatf("%s: memory took byte %0d of %010h as %02h, expected %02h", what, k, addr,
                                     env.mem.writes[i].data[8*k+:8], line[8*k+:8]));
          break;
        end
    end
    expect_true(env.mem.peek(addr[39:6]) == line && !(env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]]),
                $sformatf("%s: memory holds %010h with wrong data or poison", what, addr));
  endfunction

  // A full-line write miss of L with two zero-strobe write hits behind it in one burst, then a
  // one-beat write of L from partition 1. The two hits each write a clean tag at T4 and leave the
  // next T0 cycle empty, which holds off the fill of L until the late write has merged into it.
  task round(int unsigned kind, bit early_read);
    akg_axi_burst burst;
    akg_axi_burst late;
    akg_axi_burst read;
    bit [39:0] addr;
    bit [39:0] neighbours[2];
    bit [31:0] strobes;
    bit [11:0] row_field;
    bit flipped;
    bit merged;
    bit filled;
    int unsigned expected[2][4];
    int unsigned half;
    int unsigned word;
    int unsigned since_aw;
    int unsigned since_write;
    int unsigned since_fetch;
    int unsigned since_read;
    int unsigned fills_before;
    int unsigned waited;
    longint unsigned alloc_cycle;
    longint unsigned merge_cycle;
    longint unsigned fill_cycle;
    string what;
    bit [63:0] words[$];
    int row;

    rounds++;
    addr = env.line_addr(next_tag++, fresh_triple());
    neighbours[0] = addr + 64;
    neighbours[1] = addr + 128;
    half = $urandom_range(1);
    strobes = late_strobes(kind);
    case (kind)
      0: what = $sformatf("%s control half %0d", name, half);
      1: what = $sformatf("%s part of a word half %0d", name, half);
      2: what = $sformatf("%s whole words half %0d", name, half);
      default: what = $sformatf("%s whole and part words half %0d", name, half);
    endcase
    if (early_read) what = {what, " read early"};
    akg_report::info($sformatf("%s: line %010h, late strobes %08h", what, addr, strobes));

    // Bring the neighbours in clean, with the commit monitor following the sets from empty
    model.reset();
    model.log.delete();
    akg_repl_model::current = model;
    foreach (neighbours[i]) read_line(neighbours[i]);
    env.drain();
    idle(40);
    clear_counters();
    clear_log();
    fills_before = model.fills;
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_fetch = env.mem.fetches.size();

    // Queue the burst and the late write together
    burst = make(1, addr, 5, 5, BURST_INCR, 8'h61, 0);
    for (int unsigned beat = 2; beat < 6; beat++) burst.wstrb[beat] = '0;
    late = make(1, addr + 40'(32 * half), 0, 5, BURST_INCR, 8'h62, 1);
    late.wstrb[0] = strobes;
    if (kind == 0) note_write(burst);
    else env.scoreboard.expect_write_refused(burst);
    if (kind == 0 || kind == 2) note_write(late);
    else env.scoreboard.expect_write_refused(late);
    if (kind != 0) env.scoreboard.may_fail[addr[39:6]] = 2'b11;
    send(burst);
    send(late);

    // Break the buffered row of L as soon as it is written, and follow the commits of L
    line_words({burst.wdata[1], burst.wdata[0]}, words);
    flipped = kind == 0;
    merged = 0;
    filled = 0;
    alloc_cycle = 0;
    merge_cycle = 0;
    fill_cycle = 0;
    row = -1;
    waited = 0;
    while (!(flipped && merged && filled) && waited < 400) begin
      if (!flipped) begin
        search_row(WDB, words, 0, row);
        if (row >= 0) begin
          word = $urandom_range(8);
          flip_word(WDB, row, word, 2, $sformatf("word %0d of the write of %010h", word, addr));
          row_field = buffer_field(row, 2);
          flipped = 1;
        end
      end
      foreach (model.log[i]) begin
        if (model.log[i].line != addr[39:6] || !model.log[i].write) continue;
        if (model.log[i].outcome == OUT_ALLOC && alloc_cycle == 0) alloc_cycle = model.log[i].cycle;
        if (model.log[i].outcome != OUT_ALLOC && merge_cycle == 0) begin
          merge_cycle = model.log[i].cycle;
          merged = 1;
          if (model.log[i].outcome == OUT_MERGE) reached++;
          else akg_report::info($sformatf("%s: late write committed as %s", what, model.log[i].outcome.name()));
        end
      end
      if (!filled && model.fills > fills_before) begin
        filled = 1;
        fill_cycle = env.sys.cycle;
      end

      // Let the retire pass unwatched, because the model follows front ops and fills only
      if (merged && filled) akg_repl_model::current = null;
      idle(1);
      waited++;
    end
    akg_repl_model::current = null;
    expect_true(flipped, $sformatf("%s: buffered row of %010h never found", what, addr));
    expect_true(merged && model.log.size() > 0 && merge_cycle > alloc_cycle && alloc_cycle != 0,
                $sformatf("%s: no allocation of %010h followed by a late commit", what, addr));
    foreach (model.log[i])
      if (model.log[i].line == addr[39:6] && model.log[i].cycle == merge_cycle)
        expect_true(model.log[i].outcome == OUT_MERGE,
                    $sformatf("%s: late write of %010h committed as %s, not merged into the pending fill", what, addr,
                              model.log[i].outcome.name()));
    akg_report::info($sformatf("%s: allocation at cycle %0d, late write merged %0d cycles later, fill seen %0d cycles after the merge",
                               what, alloc_cycle, merge_cycle - alloc_cycle, fill_cycle - merge_cycle));

    // Both writes answer once the fill has committed
    env.axi.wait_done(burst, 5000);
    env.axi.wait_done(late, 5000);
    if (kind == 0) begin
      expect_true(burst.done && burst.bresp == RESP_OKAY, $sformatf("%s: burst answered %0d", what, burst.bresp));
      expect_true(late.done && late.bresp == RESP_OKAY, $sformatf("%s: late write answered %0d", what, late.bresp));
    end else begin
      expect_true(burst.done && burst.bresp == RESP_SLVERR,
                  $sformatf("%s: burst answered %0d, expected SLVERR", what, burst.bresp));
      expect_true(late.done && late.bresp == (kind == 2 ? RESP_OKAY : RESP_SLVERR),
                  $sformatf("%s: late write answered %0d, expected %s", what, late.bresp,
                            kind == 2 ? "OKAY" : "SLVERR"));
    end

    // A merge is a miss of the late write's partition without a fetch or a write-through
    expected = '{'{2, 1, 0, 0}, '{0, 1, 0, 0}};
    check_counters(expected, what);
    if (kind != 2)
      expect_true(fetch_count(addr, since_fetch) == 0, $sformatf("%s: line %010h fetched", what, addr));

    // Read the line while its retire may still wait, then after it
    since_read = env.mem.fetches.size();
    if (early_read) begin
      read = line_op(0, addr, 8'h63, 0);
      run_one(read);
      akg_report::info($sformatf("%s: read after the writes answered %p", what, read.rresp));
    end
    idle(300);
    env.scoreboard.may_fail.delete(addr[39:6]);
    since_fetch = env.mem.fetches.size();
    case (kind)
      0: begin
        check_line(addr, what);
        expect_true(fetch_count(addr, since_fetch) == 0, $sformatf("%s: line %010h left the cache", what, addr));
      end
      2: check_line(addr, what);
      default: begin
        // Nothing was applied, so the line was dropped and memory's copy comes back, fetched by
        // the early read or by this one
        check_line(addr, what);
        expect_true(fetch_count(addr, since_read) == 1, $sformatf("%s: read of %010h fetched %0d times", what, addr,
                                                                  fetch_count(addr, since_read)));
      end
    endcase
    check_line(neighbours[0], what);
    check_line(neighbours[1], what);

    // Memory keeps its copy unless an applied write needs the line written back, with poison
    evict_set(env.set_of(addr));
    idle(300);
    if (kind == 2) check_good_words(addr, since_aw, since_write, what);
    else check_memory_writes(addr, since_aw, since_write, 0, what);
    for (int unsigned i = since_write; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line == addr[39:6])
        akg_report::info($sformatf("%s: memory took a write of %010h at cycle %0d, %0d cycles after the merge", what,
                                   addr, env.mem.writes[i].cycle, env.mem.writes[i].cycle - merge_cycle));
    case (kind)
      0: expect_true(memory_writes(addr, since_write) == 1 && poisoned_writes(addr, since_aw) == 0,
                     $sformatf("%s: line %010h written %0d times, %0d poisoned, expected one clean write-back", what,
                               addr, memory_writes(addr, since_write), poisoned_writes(addr, since_aw)));
      1, 3: expect_true(memory_writes(addr, since_write) == 0,
                           $sformatf("%s: line %010h written %0d times, expected memory to keep its copy", what, addr,
                                     memory_writes(addr, since_write)));
    endcase

    // One WDB_UE for the row, beside reads of the stored bad words and fetches of a poisoned line
    if (kind == 0) expect_quiet(what);
    else expect_log(WDB_UE, row_field, 1, 1, what, (16'h1 << DATA_UE) | (16'h1 << FILL));
    if (kind != 0) restore_last();
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();
    watch_memory();
    for (int unsigned kind = 0; kind < 4; kind++) begin
      round(kind, 0);
      round(kind, 1);
    end
    round(0, 0);
    akg_report::info($sformatf("%s: the late write merged into the pending fill in %0d of %0d rounds", name, reached,
                               rounds));
    expect_true(reached == rounds, $sformatf("%s: %0d of %0d rounds merged", name, reached, rounds));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Whole-word merges into a failed full-line write, against the outcome that keeps good data

class akg_test_full_write_word_merge extends akg_test_full_write_partial_merge;
  function new(akg_env env);
    super.new(env);
    name = "full_write_word_merge";
  endfunction

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();
    watch_memory();
    round(0, 0);
    for (int unsigned i = 0; i < 6; i++) round(2, i % 2);
    round(0, 1);
    akg_report::info($sformatf("%s: the late write merged into the pending fill in %0d of %0d rounds", name, reached,
                               rounds));
    expect_true(reached == rounds, $sformatf("%s: %0d of %0d rounds merged", name, reached, rounds));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_partial_merge_test(string name, akg_env env);
  akg_test_full_write_partial_merge full_write_partial_merge;
  akg_test_full_write_word_merge full_write_word_merge;
  case (name)
    "full_write_partial_merge": begin full_write_partial_merge = new(env); return full_write_partial_merge; end
    "full_write_word_merge": begin full_write_word_merge = new(env); return full_write_word_merge; end
    default: return null;
  endcase
endfunction
