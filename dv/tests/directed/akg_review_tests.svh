// Merges around a fill's grant and evictions of a failed line

// Reads and writes to a missed line, sent at each cycle from before the fetch's last beat to
// after the fill has committed
class akg_test_merge_sweep extends akg_directed_test;
  int unsigned latency = 40;
  longint unsigned last_beat[$];

  // Cycles from the fetch's last beat at which the second op of a pattern was taken
  int seen[int];

  // Op patterns, the miss first
  string patterns[6] = '{"RR", "WW", "WR", "RW", "WWR", "RRW"};

  function new(akg_env env);
    super.new(env);
    name = "merge_sweep";
  endfunction

  // Record the last R beat of every fetch
  task watch_fetch_data();
    fork
      forever begin
        @(negedge env.mem.vif.clk);
        if (env.mem.vif.rst_n !== 1'b1) continue;
        if (env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast) last_beat.push_back(env.mem.vif.cycle);
      end
    join_none
  endtask

  // A write of one 4-byte word of the line
  function akg_axi_burst word_write(bit [39:0] line, int unsigned word, bit [7:0] id);
    akg_axi_burst b;
    b = make(1, line + 40'(4 * word), 0, 2, BURST_INCR, id, 0);
    note_write(b);
    return b;
  endfunction

  // Send the miss, then the pattern's other ops at the given offset from the fetch's data
  task round(int unsigned kind, bit [39:0] line, int offset);
    string pattern;
    akg_axi_burst ops[$];
    akg_axi_burst b;
    longint unsigned fetch_at;
    longint target;
    longint unsigned beat;
    int unsigned words[$];
    int unsigned waited;
    int measured;
    pattern = patterns[kind];
    words = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15};
    words.shuffle();

    // Send the miss and wait for its fetch
    if (pattern[0] == "W") b = word_write(line, words.pop_front(), 8'h10);
    else b = line_op(0, line, 8'h30, 0);
    ops.push_back(b);
    send(b);
    waited = 0;
    while (fetches_of(line) == 0 && waited < 2000) begin
      idle(1);
      waited++;
    end
    if (fetches_of(line) == 0) begin
      akg_report::fail($sformatf("%s: miss of %010h sent no fetch", name, line));
      env.drain();
      return;
    end
    fetch_at = fetch_cycle[fetch_cycle.size() - 1];

    // Send the rest back to back at the offset
    target = longint'(fetch_at) + longint'(latency) + longint'(offset);
    while (longint'(env.mem.vif.cycle) + 1 < target) idle(1);
    for (int k = 1; k < pattern.len(); k++) begin
      if (pattern[k] == "W") b = word_write(line, words.pop_front(), 8'h20 + k);
      else b = line_op(0, line, 8'h30 + k, 0);
      ops.push_back(b);
      send(b);
    end
    env.drain();

    // Every op completes with OKAY, the line is fetched once and holds every write
    foreach (ops[k]) begin
      if (ops[k].write)
        expect_true(ops[k].done && ops[k].bresp == RESP_OKAY,
                    $sformatf("%s: %s answered %0d", name, ops[k].describe(), ops[k].bresp));
      else
        expect_true(ops[k].done && ops[k].rresp[0] == RESP_OKAY && ops[k].rresp[1] == RESP_OKAY,
                    $sformatf("%s: %s answered %p", name, ops[k].describe(), ops[k].rresp));
    end
    expect_true(fetches_of(line) == 1,
                $sformatf("%s: %s at offset %0d fetched %010h %0d times", name, pattern, offset, line, fetches_of(line)));
    check_line(line, $sformatf("%s %s offset %0d", name, pattern, offset));

    // Note where the second op landed against the fetch's last beat
    beat = 0;
    foreach (last_beat[i]) if (last_beat[i] > fetch_at && beat == 0) beat = last_beat[i];
    b = ops[1];
    measured = int'(b.write ? b.data_cycle : b.addr_cycle) - int'(beat);
    if (seen.exists(measured)) seen[measured]++;
    else seen[measured] = 1;
    akg_report::debug($sformatf("%s: %s at offset %0d taken %0d cycles after the last beat", name, pattern, offset,
                                measured));
  endtask

  virtual task body();
    bit [39:0] base = 40'h00_2100_0000;
    int unsigned count;
    string text;
    env.mem.fixed_latency = latency;
    watch_memory();
    watch_fetch_data();
    count = 0;
    foreach (patterns[p]) begin
      seen.delete();
      for (int offset = -10; offset <= 16; offset++) begin
        round(p, base + 40'(count * 64 * 3), offset);
        count++;
      end
      text = "";
      for (int m = -30; m <= 30; m++) if (seen.exists(m)) text = {text, $sformatf(" %0d", m)};
      akg_report::info($sformatf("%s: %s done, second op taken at%s cycles from the last fetch beat", name,
                                 patterns[p], text));
    end
    akg_report::info($sformatf("%s: done, %0d lines", name, count));
  endtask
endclass

// A failed read-modify-write on a clean line whose line is evicted before its retire commits
class akg_test_failed_rmw_evict extends akg_error_log_test;
  // Rounds whose eviction read the failed line before the retire
  int unsigned reached = 0;
  function new(akg_env env);
    super.new(env);
    name = "failed_rmw_evict";
  endfunction

  // Read a miss into each group after group 0 in turn, which brings the set's counter back to 0
  task cycle_groups(int unsigned set);
    for (int unsigned g = 1; g < env.ways / 4; g++) read_line(fresh_line(set));
  endtask

  // Leave the clean line at the bottom of group 0 with a second line just above it, and the
  // set's counter at group 0. A fresh set starts in way order with its counter at 0.
  task arrange(int unsigned set, output bit [39:0] victim, output bit [39:0] above);
    victim = fresh_line(set);
    read_line(victim);
    read_line(victim);
    cycle_groups(set);
    above = fresh_line(set);
    read_line(above);
    read_line(above);
    cycle_groups(set);
  endtask

  task round(int unsigned delay, int unsigned half);
    akg_axi_burst failing;
    akg_axi_burst lift;
    akg_axi_burst miss;
    bit [39:0] victim;
    bit [39:0] above;
    bit [39:0] newcomer;
    bit [511:0] old_line;
    int unsigned set;
    int unsigned counts[16];
    string what;
    int way;
    set = fresh_set();
    arrange(set, victim, above);
    old_line = env.mem.peek(victim[39:6]);
    what = $sformatf("%s delay %0d half %0d", name, delay, half);
    find_way(victim, way);
    if (way < 0) return;
    flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("clean line %010h", victim));

    // The failing write lifts the victim over the line above, a write to that line drops it back
    // to the bottom, and a write miss then evicts it
    failing = make(1, victim + 40'(32 * half), 0, 5, BURST_INCR, 8'h61, 0);
    failing.wstrb[0][$urandom_range(31)] = 0;
    env.scoreboard.expect_write_refused(failing);
    lift = make(1, above + 40'(32 * $urandom_range(1)), 0, 5, BURST_INCR, 8'h62, 0);
    lift.wstrb[0] = '1;
    note_write(lift);
    newcomer = fresh_line(set);
    miss = make(1, newcomer + 40'(4 * $urandom_range(15)), 0, 2, BURST_INCR, 8'h63, 0);
    note_write(miss);
    send(failing);
    idle(delay);
    send(lift);
    send(miss);
    env.drain();
    expect_true(failing.done && failing.bresp == RESP_SLVERR,
                $sformatf("%s: failed read-modify-write of %010h answered %0d", what, victim, failing.bresp));
    expect_true(lift.done && lift.bresp == RESP_OKAY, $sformatf("%s: write to %010h answered %0d", what, above,
                                                               lift.bresp));
    expect_true(miss.done && miss.bresp == RESP_OKAY, $sformatf("%s: write miss to %010h answered %0d", what, newcomer,
                                                               miss.bresp));
    idle(300);

    // Memory keeps its good copy of the clean line, which a read then fetches again
    expect_true(!written_back(victim), $sformatf("%s: clean line %010h was written back", what, victim));
    expect_true(env.mem.peek(victim[39:6]) == old_line && !(env.mem.poison.exists(victim[39:6]) &&
                                                            env.mem.poison[victim[39:6]]),
                $sformatf("%s: memory copy of %010h changed", what, victim));
    check_line(victim, what);
    check_line(above, what);
    check_line(newcomer, what);

    // A second DATA_UE shows that the eviction read the failed line before the retire
    read_counts(counts);
    if (counts[DATA_UE] >= 2) reached++;
    akg_report::info($sformatf("%s: line %010h in way %0d, %0d uncorrectable reads logged", what, victim, way,
                               counts[DATA_UE]));
    restore_last();

    // The scrubber may read the bad row once more before the new line overwrites it
    expect_log(DATA_UE, set_way_field(set, way), 1, 3, what);
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_memory();
    for (int unsigned delay = 0; delay <= 6; delay++)
      for (int unsigned half = 0; half < 2; half++) round(delay, half);
    akg_report::info($sformatf("%s: the eviction read the failed line in %0d of 14 rounds", name, reached));
    expect_true(reached != 0, $sformatf("%s: no eviction read the failed line before its retire", name));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_review_test(string name, akg_env env);
  akg_test_merge_sweep merge_sweep;
  akg_test_failed_rmw_evict failed_rmw_evict;
  case (name)
    "merge_sweep": begin merge_sweep = new(env); return merge_sweep; end
    "failed_rmw_evict": begin failed_rmw_evict = new(env); return failed_rmw_evict; end
    default: return null;
  endcase
endfunction
