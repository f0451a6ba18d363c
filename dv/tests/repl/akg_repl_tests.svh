// Replacement and miss-handling tests

// Scoreboard that expects SLVERR for the line ops that the failed-line table refused
class akg_flt_scoreboard extends akg_scoreboard;
  akg_repl_model model;

  function new(akg_mem_model mem, int unsigned parts, akg_repl_model model);
    super.new(mem, parts);
    this.model = model;
  endfunction

  // Take the model's refusals of a burst's lines and return the lines refused
  function void take_refusals(akg_axi_burst b, ref bit [33:0] lines[$]);
    bit [33:0] all[$];
    lines.delete();
    b.lines(all);
    foreach (all[i]) begin
      foreach (model.refused[k]) begin
        if (model.refused[k].line == all[i] && model.refused[k].write == b.write) begin
          model.refused.delete(k);
          lines.push_back(all[i]);
          break;
        end
      end
    end
  endfunction

  // Mark the refused lines as SLVERR on every beat for the base checks
  virtual function void read_done(akg_axi_burst b);
    bit [33:0] lines[$];
    bit [1:0] saved[bit [33:0]];
    if (b.bad != BAD_NONE) begin
      super.read_done(b);
      return;
    end
    take_refusals(b, lines);
    foreach (lines[i]) begin
      if (uncorrectable.exists(lines[i])) saved[lines[i]] = uncorrectable[lines[i]];
      uncorrectable[lines[i]] = 2'b11;
    end
    super.read_done(b);
    foreach (lines[i]) begin
      if (saved.exists(lines[i])) uncorrectable[lines[i]] = saved[lines[i]];
      else uncorrectable.delete(lines[i]);
    end
  endfunction

  // Check a write with a refused line here. A write refused on every line changes nothing, so
  // it leaves the write log, and one refused in part is kept as uncertain.
  virtual function void write_done(akg_axi_burst b);
    bit [33:0] lines[$];
    bit decerr;
    if (b.bad != BAD_NONE) begin
      super.write_done(b);
      return;
    end
    take_refusals(b, lines);
    if (lines.size() == 0) begin
      super.write_done(b);
      return;
    end
    foreach (writes_open[i]) begin
      if (writes_open[i] == b) begin
        writes_open.delete(i);
        break;
      end
    end
    writes_checked++;
    b.resolved = 1;

    // Allow DECERR only from memory's answer for another line of the write
    decerr = 0;
    foreach (b.line_list[i]) begin
      bit taken;
      taken = 0;
      foreach (lines[k]) if (lines[k] == b.line_list[i]) taken = 1;
      if (taken) continue;
      foreach (mem.fetch_errors[k])
        if (mem.fetch_errors[k].line == b.line_list[i] && mem.fetch_errors[k].resp == RESP_DECERR &&
            mem.fetch_errors[k].cycle >= b.addr_cycle && mem.fetch_errors[k].cycle <= b.done_cycle) decerr = 1;
      foreach (mem.write_errors[k])
        if (mem.write_errors[k].line == b.line_list[i] && mem.write_errors[k].resp == RESP_DECERR &&
            mem.write_errors[k].cycle >= b.addr_cycle && mem.write_errors[k].cycle <= b.done_cycle) decerr = 1;
    end
    if (b.bresp == RESP_SLVERR || (decerr && b.bresp == RESP_DECERR)) akg_report::pass();
    else
      akg_report::fail($sformatf("BRESP %0d, expected SLVERR for %s, refused by the failed-line table on %0d of %0d lines",
                                 b.bresp, b.describe(), lines.size(), b.line_list.size()));
    if (lines.size() < b.line_list.size()) begin
      b.uncertain = 1;
      return;
    end
    foreach (write_log[i]) begin
      if (write_log[i] == b) begin
        write_log.delete(i);
        break;
      end
    end
  endfunction
endclass

class akg_repl_test extends akg_model_case_test;
  akg_repl_model model;
  bit [3:0] masks[];

  function new(akg_env env);
    super.new(env);
    model = new(env.ways, env.sets, env.mshrs, env.wbufs, env.parts);
    model.mem = env.mem;
    masks = new[env.parts];
    foreach (masks[p]) masks[p] = 4'(all_groups());
  endfunction

  function string build_name();
    return env.ways == 16 ? "large" : "small";
  endfunction

  // Write a partition's group mask and tell the model once the write has completed
  task set_mask(int unsigned part, bit [3:0] mask);
    bit slverr;
    env.apb.write(AKG_SLC_GMASK_OFFSET(part), 32'(mask), slverr);
    expect_true(!slverr, $sformatf("%s: GMASK%0d write answered PSLVERR", name, part));
    masks[part] = mask & 4'(all_groups());
    model.set_mask(part, mask);
  endtask

  task restore_masks();
    for (int unsigned p = 0; p < env.parts; p++) if (masks[p] != 4'(all_groups())) set_mask(p, 4'(all_groups()));
  endtask

  // Partition that allocates for a burst
  function int unsigned alloc_part(akg_axi_burst b);
    return (b.write && b.user[2]) ? int'(b.user[4:3]) : int'(b.user[1:0]);
  endfunction

  // Split a burst into its line operations and queue them in the model as expected commits
  function void expect_ops(akg_axi_burst b);
    akg_expected_op op;
    bit [63:0] covered;
    bit [39:0] beat;
    int unsigned low;
    int unsigned high;
    bit open;
    if (!model.strict) return;
    open = 0;
    covered = 0;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      beat = b.beat_addr(i);
      if (open && beat[39:6] != op.line) begin
        op.full = b.write && covered == '1;
        model.expected.push_back(op);
        open = 0;
      end
      if (!open) begin
        op = '{line: beat[39:6], write: b.write, alloc_part: alloc_part(b), full: 0};
        covered = 0;
        open = 1;
      end
      if (b.write) begin
        b.lanes(i, low, high);
        for (int unsigned k = low; k <= high; k++) if (b.wstrb[i][k]) covered[{beat[5], 5'(k)}] = 1;
      end
    end
    op.full = b.write && covered == '1;
    model.expected.push_back(op);
  endfunction

  // Wait until nothing is in flight in the slice or at memory
  task wait_quiet(int unsigned limit = 50000);
    int unsigned waited = 0;
    while (!(model.quiet() && env.mem.idle() && env.axi.pending() == 0) && waited < limit) begin
      idle(1);
      waited++;
    end
    if (waited >= limit) akg_report::fail($sformatf("%s: slice not quiet after %0d cycles", name, limit));
    idle(4);
  endtask

  // Send one burst alone, predicted op by op, and let everything it started finish
  task run_alone(akg_axi_burst b, bit quiet = 1);
    expect_ops(b);
    run_one(b);
    if (!b.done) akg_report::fail($sformatf("%s: %s did not complete", name, b.describe()));
    if (quiet) wait_quiet();
  endtask

  task read_alone(bit [39:0] addr, int part = 0);
    run_alone(line_op(0, addr, -1, part), 0);
  endtask

  // Send a burst with its ops predicted, and return once they have committed, without waiting for
  // the response
  task send_predicted(akg_axi_burst b, int unsigned limit = 5000);
    int unsigned waited = 0;
    expect_ops(b);
    if (b.write) note_write(b);
    send(b);
    while (model.expected.size() != 0 && waited < limit) begin
      idle(1);
      waited++;
    end
    if (model.expected.size() != 0)
      akg_report::fail($sformatf("%s: ops of %s did not commit within %0d cycles", name, b.describe(), limit));
  endtask

  // Line that the model holds in a way of a set, or zero
  function bit [39:0] line_in_way(int unsigned set, int unsigned way);
    akg_repl_set s;
    s = model.set_state(set);
    if (!s.valid[way]) return 0;
    return {s.tag[way], 6'd0};
  endfunction

  // Check that every expected op committed
  function void expect_all_committed();
    expect_true(model.expected.size() == 0,
                $sformatf("%s: %0d expected ops never committed", name, model.expected.size()));
  endfunction

  function void summary();
    akg_report::info($sformatf("%s: model checked %0d outcomes (%0d hits, %0d misses, %0d fills, %0d replays)", name,
                               model.checked, model.hits, model.misses, model.fills, model.replays));
    akg_report::info($sformatf("%s: %0d allocations, %0d without allocation, %0d merges, %0d dirty evictions, %0d error fills",
                               name, model.allocations, model.no_allocations, model.merges, model.evictions,
                               model.error_fills));
    if (model.failed_lines != 0 || model.dropped_lines != 0)
      akg_report::info($sformatf("%s: %0d failed lines, %0d dropped, %0d ops refused", name, model.failed_lines,
                                 model.dropped_lines, model.refusals));
    if (model.late_releases != 0)
      akg_report::info($sformatf("%s: %0d misses that passed over a bottom way freed by a fill in the set one to three cycles earlier",
                                 name, model.late_releases));
  endfunction

  // Print a figure that has no target
  function void report_figure(string what, real figure, string unit);
    $display("make test: %s %0.2f %s (no target)", what, figure, unit);
  endfunction
endclass

// Random single-outstanding traffic with every outcome predicted
class akg_test_repl_predict extends akg_repl_test;
  localparam bit [11:0] FLT_STATUS = 12'h0C0;
  localparam bit [11:0] FLT_CLEAR = 12'h0C4;
  localparam bit [11:0] FLT_DROP_LO = 12'h0C8;
  localparam bit [11:0] FLT_DROP_HI = 12'h0CC;
  localparam bit [11:0] FLT_LINE_LO = 12'h0D0;

  int unsigned requests = 1500;
  int unsigned pool_sets[$];
  int unsigned tags_per_set;
  akg_flt_scoreboard flt_scoreboard;

  // Requests the failed-line table and its overflow have been held for, and their limits
  int unsigned flt_held = 0;
  int unsigned flt_hold = 0;
  int unsigned overflow_held = 0;
  int unsigned overflow_hold = 0;
  int unsigned flt_clears = 0;

  // Pool lines whose every write memory refuses, with the requests left before the mark is lifted
  int unsigned refusing[bit [39:0]];

  function new(akg_env env);
    super.new(env);
    name = "repl_predict";

    // Put the refusal-aware scoreboard in place of the plain one
    flt_scoreboard = new(env.mem, env.parts, model);
    foreach (env.monitor.listeners[i])
      if (env.monitor.listeners[i] == env.scoreboard) env.monitor.listeners[i] = flt_scoreboard;
    env.scoreboard = flt_scoreboard;
  endfunction

  task read_reg(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: read of %03h answered PSLVERR", name, addr));
  endtask

  // Compare FLT_STATUS, the entries and the dropped line with the model
  task check_flt(string when);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    bit [39:0] expected;
    read_reg(FLT_STATUS, status);
    expect_true(status[3:0] == {model.flt_valid[3], model.flt_valid[2], model.flt_valid[1], model.flt_valid[0]} &&
                status[8] == model.flt_overflow && status[31:9] == 0 && status[7:4] == 0,
                $sformatf("%s: FLT_STATUS %08h %s, the model holds valid %b%b%b%b overflow %0d", name, status, when,
                          model.flt_valid[3], model.flt_valid[2], model.flt_valid[1], model.flt_valid[0],
                          model.flt_overflow));
    for (int i = 0; i < 4; i++) begin
      read_reg(FLT_LINE_LO + 12'(8 * i), low);
      read_reg(FLT_LINE_LO + 12'(8 * i + 4), high);
      expected = model.flt_valid[i] ? {model.flt_line[i], 6'd0} : 40'd0;
      expect_true({high, low} == {24'd0, expected},
                  $sformatf("%s: FLT_LINE%0d reads %02h_%08h %s, the model holds %010h", name, i, high, low, when,
                            expected));
    end
    read_reg(FLT_DROP_LO, low);
    read_reg(FLT_DROP_HI, high);
    expected = model.flt_overflow ? {model.flt_drop_line, 6'd0} : 40'd0;
    expect_true({high, low} == {24'd0, expected},
                $sformatf("%s: FLT_DROP reads %02h_%08h %s, the model holds %010h", name, high, low, when, expected));
  endtask

  // Check every failed line against memory's record of its refused write-backs
  function void check_failed_in_memory();
    int unsigned count;
    for (int i = 0; i < 4; i++) begin
      if (!model.flt_valid[i]) continue;
      count = 0;
      foreach (env.mem.write_errors[k]) if (env.mem.write_errors[k].line == model.flt_line[i]) count++;
      expect_true(count >= 2, $sformatf("%s: failed line %09h has %0d refused writes at memory", name,
                                        model.flt_line[i], count));
    end
  endfunction

  // Make memory refuse every write of a few pool lines for a while, so that their evictions fail
  // twice on top of the random refusals, which fill the table only now and then
  function void mark_refusing();
    bit [39:0] line;
    bit [39:0] marked[$];

    // Lift the marks of lines that entered the table or ran out of requests
    foreach (refusing[l]) marked.push_back(l);
    foreach (marked[i]) begin
      if (model.failed_entry(marked[i][39:6]) >= 0 || refusing[marked[i]] == 0) begin
        env.mem.b_error_line.delete(marked[i][39:6]);
        refusing.delete(marked[i]);
      end else refusing[marked[i]]--;
    end

    // Mark another line now and then
    if (refusing.size() >= 6 || $urandom_range(9) != 0) return;
    line = pool_line();
    if (refusing.exists(line)) return;
    refusing[line] = 200;
    env.mem.b_error_line[line[39:6]] = RESP_SLVERR;
  endfunction

  // Clear some entries and the overflow once the table has held them for a while, so that the
  // pool keeps allocating. The overflow refuses every miss, so it is held for a few requests only.
  task clear_flt();
    bit [3:0] entries;
    bit slverr;
    if (model.flt_empty()) begin
      flt_held = 0;
      return;
    end
    if (flt_held == 0) flt_hold = $urandom_range(300, 100);
    flt_held++;
    if (!model.flt_overflow) overflow_held = 0;
    else begin
      if (overflow_held == 0) overflow_hold = $urandom_range(16, 4);
      overflow_held++;
    end
    if (flt_held < flt_hold && !(model.flt_overflow && overflow_held >= overflow_hold)) return;
    check_failed_in_memory();
    check_flt("before the clear");
    entries = 4'($urandom_range(15));
    if (entries == 0 || $urandom_range(3) == 0) entries = 4'hf;
    env.apb.write(FLT_CLEAR, {23'd0, model.flt_overflow, 4'd0, entries}, slverr);
    expect_true(!slverr, $sformatf("%s: FLT_CLEAR write answered PSLVERR", name));
    model.flt_clear(entries, model.flt_overflow);
    flt_clears++;
    check_flt($sformatf("after clearing entries %b", entries));
    flt_held = 0;
    overflow_held = 0;
  endtask

  function bit [39:0] pool_line();
    return env.line_addr(32'h40 + $urandom_range(tags_per_set - 1), pool_sets[$urandom_range(pool_sets.size() - 1)]);
  endfunction

  function bit [3:0] random_mask();
    bit [3:0] mask;
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick < 4) return 4'(all_groups());
    mask = 4'($urandom) & 4'(all_groups());
    if (mask == 0) mask = 1;
    return mask;
  endfunction

  virtual function akg_axi_burst random_request();
    akg_axi_burst b;
    bit [39:0] addr;
    int unsigned kind;
    int unsigned part;
    part = $urandom_range(env.parts - 1);
    addr = pool_line();
    kind = $urandom_range(99);
    if (kind < 40) b = line_op(0, addr, -1, part);
    else if (kind < 55) b = make(0, addr + 40'($urandom_range(63)), 0, $urandom_range(5), BURST_INCR, -1, part);
    else if (kind < 70) b = line_op(1, addr, -1, part);
    else if (kind < 85) begin
      b = make(1, addr + 40'(8 * $urandom_range(7)), $urandom_range(3), 3, BURST_INCR, -1, part);
    end else if (kind < 95) begin
      // Stash write into a named partition
      b = line_op(1, addr, -1, part);
      if ($urandom_range(1)) akg_fill_write(b, 70);
      b.user = {2'($urandom_range(env.parts - 1)), 1'b1, 2'(part)};
    end else begin
      // Two lines in neighbouring sets
      b = make($urandom_range(1), addr + 40'(32 * $urandom_range(1)), 2, 5, BURST_INCR, -1, part);
      if (b.crosses_4k()) b = line_op(0, addr, -1, part);
    end
    return b;
  endfunction

  virtual task between_requests(int unsigned n);
  endtask

  virtual task body();
    akg_axi_burst b;
    int unsigned base;
    model.strict = 1;
    tags_per_set = env.ways + env.ways / 2;

    // Fail a few fetches and writes, so that error fills leave empty ways
    env.mem.r_error_pct = 2;
    env.mem.b_error_pct = 2;

    // Pick pairs of neighbouring sets, so that two-line bursts stay in the pool
    for (int i = 0; i < 3; i++) begin
      bit taken;
      base = 2 * $urandom_range(env.sets / 2 - 1);
      taken = 0;
      foreach (pool_sets[k]) if (pool_sets[k] == base) taken = 1;
      if (taken) continue;
      pool_sets.push_back(base);
      pool_sets.push_back(base + 1);
    end
    akg_report::info($sformatf("%s: %0d requests on %0d sets of %0d lines", name, requests, pool_sets.size(),
                               tags_per_set));

    for (int n = 0; n < requests; n++) begin
      // Change a mask now and then, between requests
      if ($urandom_range(49) == 0) set_mask($urandom_range(env.parts - 1), random_mask());
      b = random_request();
      if (b.write) note_write(b);
      run_alone(b);
      clear_flt();
      mark_refusing();
      between_requests(n);
      if (n % 250 == 249) summary();
    end
    foreach (refusing[l]) env.mem.b_error_line.delete(l[39:6]);
    refusing.delete();
    wait_quiet();
    expect_all_committed();
    expect_true(model.refused.size() == 0,
                $sformatf("%s: %0d refused ops never answered", name, model.refused.size()));
    restore_masks();
    akg_report::info($sformatf("%s: failed-line table cleared %0d times", name, flt_clears));
    summary();
  endtask
endclass

// Scan-resistance patterns
typedef enum int {
  VISIT_RANDOM_PAIRS,
  VISIT_FIXED_PAIRS,
  VISIT_FIXED_SWEEPS
} akg_visit_e;

class akg_scan_test extends akg_repl_test;
  int unsigned sets_used = 6;
  int unsigned passes = 48;
  int unsigned settle_pass;

  function new(akg_env env);
    super.new(env);
  endfunction

  // Build one pass over the working set of a set, each touch followed by a new scan line
  function void build_pass(akg_visit_e visit, int unsigned set, bit [39:0] order[$], ref bit [39:0] pass[$]);
    if (visit == VISIT_RANDOM_PAIRS) order.shuffle();
    pass.delete();
    if (visit == VISIT_FIXED_SWEEPS) begin
      repeat (2)
        foreach (order[i]) begin
          pass.push_back(order[i]);
          pass.push_back(fresh_line(set));
        end
    end else begin
      foreach (order[i])
        repeat (2) begin
          pass.push_back(order[i]);
          pass.push_back(fresh_line(set));
        end
    end
  endfunction

  // Run the pattern and return the share of working-set accesses after warm-up that hit, in percent.
  // The first half of the passes is the warm-up. With many misses in flight in one set, a
  // working-set line that misses while every bottom way awaits a fill is not allocated, so the
  // policy takes far longer to settle than with one request outstanding.
  task measure_pattern(akg_visit_e visit, bit pipelined, output real share);
    bit [39:0] working[int unsigned][$];
    bit [39:0] order[int unsigned][$];
    bit [39:0] pass[$];
    bit in_working[bit [33:0]];
    akg_axi_burst sent[$];
    akg_axi_burst b;
    int unsigned sets[$];
    int unsigned first_log;
    int unsigned accesses;
    int unsigned hit_count;
    int unsigned merged;
    int unsigned warm_passes;
    int unsigned pass_start[];
    model.strict = !pipelined;
    warm_passes = passes / 2;
    pass_start = new[passes + 1];

    // Memory latency changes nothing one request at a time, so keep it short
    if (!pipelined) begin
      env.mem.min_latency = 8;
      env.mem.max_latency = 16;
    end
    for (int i = 0; i < sets_used; i++) begin
      sets.push_back(fresh_set());
      for (int unsigned k = 0; k < 3 * env.ways / 4; k++) begin
        working[sets[i]].push_back(fresh_line(sets[i]));
        in_working[working[sets[i]][k][39:6]] = 1;
      end
      order[sets[i]] = working[sets[i]];
      order[sets[i]].shuffle();
    end
    model.log.delete();
    model.keep_log = 1;
    first_log = 0;
    for (int unsigned n = 0; n < passes; n++) begin
      pass_start[n] = model.log.size();
      if (n == warm_passes) first_log = model.log.size();
      sent.delete();
      foreach (sets[i]) begin
        build_pass(visit, sets[i], order[sets[i]], pass);
        foreach (pass[k]) begin
          b = line_op(0, pass[k], pipelined ? -1 : 0, 0);
          if (pipelined) begin
            send(b);
            sent.push_back(b);
          end else run_alone(b, 0);
        end
      end
      foreach (sent[i]) env.axi.wait_done(sent[i], 50000);
    end
    wait_quiet();
    model.keep_log = 0;
    pass_start[passes] = model.log.size();

    // Report each pass and find the first one at the target
    settle_pass = passes;
    for (int unsigned n = 0; n < passes; n++) begin
      int unsigned pass_hits;
      int unsigned pass_accesses;
      pass_hits = 0;
      pass_accesses = 0;
      for (int unsigned i = pass_start[n]; i < pass_start[n + 1]; i++) begin
        if (!in_working.exists(model.log[i].line)) continue;
        pass_accesses++;
        if (model.log[i].outcome == OUT_HIT) pass_hits++;
      end
      akg_report::info($sformatf("%s: %s, pass %0d, %0d of %0d working-set accesses hit", name, visit.name(), n,
                                 pass_hits, pass_accesses));
      if (settle_pass == passes && pass_hits * 100 >= pass_accesses * 95) settle_pass = n;
    end

    // Count the working-set accesses after warm-up
    accesses = 0;
    hit_count = 0;
    merged = 0;
    for (int unsigned i = first_log; i < model.log.size(); i++) begin
      if (!in_working.exists(model.log[i].line)) continue;
      accesses++;
      if (model.log[i].outcome == OUT_HIT) hit_count++;
      if (model.log[i].outcome == OUT_MERGE) merged++;
    end
    share = accesses == 0 ? 0.0 : 100.0 * real'(hit_count) / real'(accesses);
    akg_report::info($sformatf("%s: %s, %s, %0d of %0d working-set accesses hit, %0d merged, %0d replays", name,
                               visit.name(), pipelined ? "many outstanding" : "one outstanding", hit_count, accesses,
                               merged, model.replays));
    expect_true(accesses == sets_used * (passes - warm_passes) * 6 * env.ways / 4,
                $sformatf("%s: %0d working-set accesses committed, expected %0d", name, accesses,
                          sets_used * (passes - warm_passes) * 6 * env.ways / 4));
    expect_all_committed();
  endtask
endclass

// Scan resistance with one request outstanding
class akg_test_scan_resist extends akg_scan_test;
  function new(akg_env env);
    super.new(env);
    name = "scan_resist";
  endfunction

  virtual task body();
    real share;
    measure_pattern(VISIT_RANDOM_PAIRS, 0, share);
    measure($sformatf("scan resistance, one outstanding, %s build, working-set hits", build_name()), share, 95.0, 1,
            "%");
    report_figure($sformatf("scan resistance, one outstanding, %s build, first pass with 95 %% hits", build_name()),
                  real'(settle_pass), "pass");
    summary();
  endtask
endclass

// Scan resistance with the pattern sent a pass at a time
class akg_test_scan_resist_pipelined extends akg_scan_test;
  function new(akg_env env);
    super.new(env);
    name = "scan_resist_pipelined";
  endfunction

  virtual task body();
    real share;
    measure_pattern(VISIT_RANDOM_PAIRS, 1, share);
    measure($sformatf("scan resistance, many outstanding, %s build, working-set hits", build_name()), share, 95.0, 1,
            "%");
    report_figure($sformatf("scan resistance, many outstanding, %s build, first pass with 95 %% hits", build_name()),
                  real'(settle_pass), "pass");
    summary();
  endtask
endclass

// Fixed visit orders of the working set, reported beside the measured pattern
class akg_test_scan_fixed_orders extends akg_scan_test;
  function new(akg_env env);
    super.new(env);
    name = "scan_fixed_orders";
  endfunction

  virtual task body();
    real share;
    sets_used = 4;
    passes = 16;
    measure_pattern(VISIT_FIXED_PAIRS, 0, share);
    report_figure($sformatf("scan resistance, fixed pairs, one outstanding, %s build, working-set hits", build_name()),
                  share, "%");
    measure_pattern(VISIT_FIXED_SWEEPS, 0, share);
    report_figure($sformatf("scan resistance, fixed sweeps, one outstanding, %s build, working-set hits", build_name()),
                  share, "%");
    summary();
  endtask
endclass

// Narrow reads streaming through consecutive half-lines
class akg_test_narrow_stream extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "narrow_stream";
  endfunction

  task stream(bit one_id, bit [39:0] base);
    int unsigned reads = 2048;
    int unsigned low;
    int unsigned high;
    longint unsigned replays_before;
    akg_axi_burst list[$];
    akg_axi_burst b;
    real rate;
    string ids;
    if (one_id) ids = "one ID";
    else ids = "random IDs";
    replays_before = model.replays;
    for (int unsigned i = 0; i < reads; i++) begin
      b = make(0, base + 40'(32 * i), 0, 5, BURST_INCR, one_id ? 0 : -1, 0);
      list.push_back(b);
      send(b);
    end
    foreach (list[i]) env.axi.wait_done(list[i], 100000);
    foreach (list[i]) expect_true(list[i].done && list[i].rresp[0] == RESP_OKAY,
                                  $sformatf("%s: %s failed", name, list[i].describe()));

    // Measure between the first and last eighth
    low = reads / 8;
    high = reads - reads / 8;
    rate = real'(high - low) * 32.0 / real'(list[high].done_cycle - list[low].done_cycle);
    report_figure($sformatf("narrow stream, %s, %s build, 32-byte reads", ids, build_name()), rate, "bytes per cycle");
    report_figure($sformatf("narrow stream, %s, %s build, replays", ids, build_name()),
                  real'(model.replays - replays_before), "replays");
    wait_quiet();
  endtask

  virtual task body();
    env.mem.fixed_latency = 60;
    stream(1, 40'h00_3000_0000);
    stream(0, 40'h00_3100_0000);
    summary();
  endtask
endclass

// A hit on the bottom line of the group that a miss in the same set selects, a few cycles apart
class akg_test_hit_bottom_race extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "hit_bottom_race";
  endfunction

  task round(bit hit_first, int unsigned gap);
    akg_axi_burst hit;
    akg_axi_burst miss;
    bit [39:0] bottom_line;
    int unsigned set;
    int unsigned group;
    int way;

    // Bring four lines into the set, so that every group's bottom holds one
    set = fresh_set();
    for (int unsigned g = 0; g < env.ways / 4; g++) read_alone(fresh_line(set));
    wait_quiet();
    way = model.victim(set, masks[0], group);
    bottom_line = line_in_way(set, way);
    if (way < 0 || bottom_line == 0) begin
      akg_report::fail($sformatf("%s: set %0d has no line at the bottom of its next group", name, set));
      return;
    end

    // Send the hit and the miss with the given gap between their addresses
    hit = line_op(0, bottom_line, 1, 0);
    miss = line_op(0, fresh_line(set), 2, 0);
    if (hit_first) begin
      expect_ops(hit);
      expect_ops(miss);
      send(hit);
      idle(gap);
      send(miss);
    end else begin
      expect_ops(miss);
      expect_ops(hit);
      send(miss);
      idle(gap);
      send(hit);
    end
    env.axi.wait_done(hit, 20000);
    env.axi.wait_done(miss, 20000);
    wait_quiet();
    expect_all_committed();
  endtask

  virtual task body();
    bit adjacent;
    model.strict = 1;
    for (int unsigned gap = 0; gap < 6; gap++) begin
      round(1, gap);
      round(0, gap);
    end

    // The hit must have been at T4 while the miss chose its victim at T3 at least once
    adjacent = 0;
    foreach (model.hit_then_alloc_gap[i]) if (model.hit_then_alloc_gap[i] == 1) adjacent = 1;
    expect_true(adjacent, $sformatf("%s: no miss chose its victim while the hit was at T4 (gaps %p)", name,
                                    model.hit_then_alloc_gap));
    akg_report::info($sformatf("%s: commit gaps from a hit to a miss in its set: %p", name, model.hit_then_alloc_gap));
    summary();
  endtask
endclass

// Misses of a partition whose every permitted bottom way awaits a fill
class akg_test_no_group_available extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "no_group_available";
  endfunction

  task round(bit full_write);
    akg_axi_burst held[$];
    akg_axi_burst b;
    bit [3:0] mask;
    int unsigned set;
    int unsigned part;
    part = env.parts - 1;
    mask = env.ways == 16 ? 4'b0101 : 4'b0011;
    set_mask(part, mask);
    set = fresh_set();

    // Reserve every permitted bottom way with fetches that memory holds
    env.mem.hold_reads = 1;
    for (int unsigned g = 0; g < env.ways / 4; g++)
      if (mask[g]) begin
        b = line_op(0, fresh_line(set), -1, part);
        send_predicted(b);
        held.push_back(b);
      end

    // Every miss of the partition is now served without allocation
    b = line_op(0, fresh_line(set), -1, part);
    send_predicted(b);
    held.push_back(b);
    b = full_write ? line_op(1, fresh_line(set), -1, part) : make(1, fresh_line(set) + 40'(8), 1, 3, BURST_INCR, -1, part);
    send_predicted(b);
    env.axi.wait_done(b, 20000);
    b = line_op(1, fresh_line(set), -1, 0);
    b.user = {2'(part), 1'b1, 2'd0};
    send_predicted(b);
    env.axi.wait_done(b, 20000);

    // A stash write from that partition into partition 0 still allocates
    b = line_op(1, fresh_line(set), -1, part);
    b.user = {2'd0, 1'b1, 2'(part)};
    send_predicted(b);

    // Merges into the held fetches still work
    send_predicted(line_op(0, {held[0].addr[39:6], 6'd0}, -1, 0));
    env.mem.hold_reads = 0;
    wait_quiet();
    expect_all_committed();
    set_mask(part, 4'(all_groups()));
  endtask

  virtual task body();
    model.strict = 1;
    for (int i = 0; i < 4; i++) round(i % 2);
    summary();
  endtask
endclass

// Miss handling at its limits, with the model following every outcome
class akg_test_miss_limits extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "miss_limits";
  endfunction

  // More read misses than MSHRs while memory holds every fetch
  task full_mshrs();
    akg_axi_burst list[$];
    longint unsigned parks_before;
    parks_before = model.parks;
    env.mem.hold_reads = 1;
    for (int unsigned i = 0; i < env.mshrs + 8; i++) begin
      list.push_back(line_op(0, fresh_line(fresh_set()), i % 16, 0));
      send(list[i]);
    end
    idle(400);
    env.mem.hold_reads = 0;
    foreach (list[i]) env.axi.wait_done(list[i], 50000);
    wait_quiet();
    expect_true(model.parks > parks_before, $sformatf("%s: no op parked on a full MSHR file", name));
    akg_report::info($sformatf("%s: full MSHR file, %0d parks", name, model.parks - parks_before));
  endtask

  // Five targets for one line: writes first, then reads, then one more that waits for the fill
  task full_targets();
    akg_axi_burst list[$];
    akg_axi_burst b;
    bit [39:0] line;
    line = fresh_line(fresh_set());
    env.mem.hold_reads = 1;
    for (int k = 0; k < 5; k++) begin
      if (k < 2) begin
        b = make(1, line + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, 8'h10, 0);
        note_write(b);
      end else b = line_op(0, line, 8'h20 + k, 0);
      list.push_back(b);
      send(b);
      idle(2);
    end
    idle(200);
    env.mem.hold_reads = 0;
    foreach (list[i]) env.axi.wait_done(list[i], 50000);
    wait_quiet();
    check_line(line, $sformatf("%s: line with five targets", name));
  endtask

  // A partial write merged into a pending fill, then a read that promotes the line at the fill
  task write_into_fill();
    akg_axi_burst list[$];
    akg_axi_burst b;
    bit [39:0] line;
    line = fresh_line(fresh_set());
    env.mem.hold_reads = 1;
    b = make(1, line + 40'(32), 0, 4, BURST_INCR, 8'h11, 0);
    note_write(b);
    list.push_back(b);
    b = make(1, line + 40'(4), 1, 2, BURST_INCR, 8'h11, 0);
    note_write(b);
    list.push_back(b);
    list.push_back(line_op(0, line, 8'h30, 0));
    foreach (list[i]) begin
      send(list[i]);
      idle(20);
    end
    idle(100);
    env.mem.hold_reads = 0;
    foreach (list[i]) env.axi.wait_done(list[i], 50000);
    wait_quiet();
    check_line(line, $sformatf("%s: partial writes merged into a fill", name));
  endtask

  virtual task body();
    model.strict = 0;
    full_mshrs();
    for (int i = 0; i < 4; i++) full_targets();
    for (int i = 0; i < 4; i++) write_into_fill();
    summary();
  endtask
endclass

// More dirty evictions than write-back entries
class akg_test_full_write_back extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "full_write_back";
  endfunction

  // Evict more dirty lines than there are write-back entries while memory holds every write response
  task full_write_back();
    akg_axi_burst list[$];
    akg_axi_burst b;
    bit [39:0] dirty[$];
    int unsigned sets[$];
    bit [3:0] saved;
    saved = masks[0];
    set_mask(0, 4'b0001);
    for (int unsigned i = 0; i < env.wbufs + 6; i++) begin
      sets.push_back(fresh_set());
      dirty.push_back(fresh_line(sets[i]));
      b = line_op(1, dirty[i], -1, 0);
      note_write(b);
      run_alone(b);
    end
    env.mem.hold_writes = 1;
    foreach (sets[i]) begin
      list.push_back(line_op(0, fresh_line(sets[i]), i % 16, 0));
      send(list[i]);
    end
    idle(400);
    env.mem.hold_writes = 0;
    foreach (list[i]) env.axi.wait_done(list[i], 50000);
    wait_quiet();
    set_mask(0, saved);
    akg_report::info($sformatf("%s: %0d dirty evictions through %0d write-back entries", name, dirty.size(),
                               env.wbufs));
  endtask

  virtual task body();
    model.strict = 0;
    full_write_back();
    summary();
  endtask
endclass

// Error fills whose victim was clean, with the victim's line written meanwhile and afterwards
class akg_test_error_fill_clean_victim extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "error_fill_clean_victim";
  endfunction

  task round(bit [1:0] resp, bit through);
    akg_axi_burst fetch;
    akg_axi_burst b;
    bit [39:0] victim_line;
    bit [39:0] line_y;
    int unsigned set;
    int unsigned other;
    int way;
    other = env.parts - 1;

    // Leave the clean victim at the bottom of group 0, the only group of partition 0
    set = fresh_set();
    victim_line = fresh_line(set);
    read_alone(victim_line);
    wait_quiet();
    way = model.lookup(victim_line[39:6]);

    // Miss on Y, which takes the victim's way, and hold its fetch
    line_y = fresh_line(set);
    env.mem.r_error_line[line_y[39:6]] = resp;
    env.mem.hold_reads = 1;
    fetch = line_op(0, line_y, 5, 0);
    send_predicted(fetch);

    // Write the victim's line elsewhere while the fetch waits
    if (through) b = make(1, victim_line + 40'(16), 0, 3, BURST_INCR, 6, 0);
    else b = line_op(1, victim_line, 6, other);
    send_predicted(b);
    env.axi.wait_done(b, 20000);
    expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: write of the victim %s answered %0d", name,
                                                          b.describe(), b.bresp));

    // Fail the fill, then write and read the victim's line
    env.mem.hold_reads = 0;
    env.axi.wait_done(fetch, 20000);
    expect_true(fetch.done && fetch.rresp[0] == resp && fetch.rresp[1] == resp,
                $sformatf("%s: read of Y %010h answered %p, memory gave %0d", name, line_y, fetch.rresp, resp));
    wait_quiet();
    env.mem.r_error_line.delete(line_y[39:6]);
    expect_true(way >= 0 && line_in_way(set, way) == 0,
                $sformatf("%s: way %0d of set %0d is not empty after the failed fill", name, way, set));
    b = make(1, victim_line + 40'(40), 1, 3, BURST_INCR, 7, 0);
    note_write(b);
    run_alone(b);
    check_line(victim_line, $sformatf("%s: victim %010h after a %s fill (%s)", name, victim_line,
                                      resp == RESP_SLVERR ? "SLVERR" : "DECERR",
                                      through ? "written through" : "allocated elsewhere"));
    check_line(victim_line, $sformatf("%s: victim %010h from partition %0d", name, victim_line, other), other);
    akg_report::info($sformatf("%s: %s fill, victim way %0d, victim line %s", name,
                               resp == RESP_SLVERR ? "SLVERR" : "DECERR", way,
                               through ? "written through" : "allocated elsewhere"));
  endtask

  // Keep the model's expectations in step with the reads check_line sends
  virtual task check_line(bit [39:0] addr, string what, int part = 0);
    model.expected.push_back('{line: addr[39:6], write: 0, alloc_part: part, full: 0});
    super.check_line(addr, what, part);
    wait_quiet();
  endtask

  virtual task body();
    model.strict = 1;
    set_mask(0, 4'b0001);
    foreach (masks[p]) if (p != 0) set_mask(p, 4'(all_groups()));
    round(RESP_SLVERR, 0);
    round(RESP_DECERR, 0);
    round(RESP_SLVERR, 1);
    round(RESP_DECERR, 1);
    restore_masks();
    expect_all_committed();
    summary();
  endtask
endclass

// Two flipped bits in a set's replacement state, which keep its parity
class akg_test_state_double_flip extends akg_repl_test;
  akg_ram_access state_ram;
  int unsigned group_bits;
  bit odd_parity;

  function new(akg_env env);
    super.new(env);
    name = "state_double_flip";
  endfunction

  // Row the model expects, positions of way w in bits 2w+1:2w, the counter above them and the
  // parity bit on top
  function bit [AKG_RAM_MAX_W-1:0] expected_row(int unsigned set);
    akg_repl_set st;
    bit [AKG_RAM_MAX_W-1:0] row;
    st = model.set_state(set);
    row = 0;
    foreach (st.pos[w]) row[2*w+:2] = 2'(st.pos[w]);
    row[2*env.ways+:2] = 2'(st.counter);
    if (group_bits == 1) row[2*env.ways+1] = 0;
    row[2*env.ways+group_bits] = (^row) ^ odd_parity;
    return row;
  endfunction

  task compare_row(int unsigned set, string when, output bit same);
    bit [AKG_RAM_MAX_W-1:0] row;
    state_ram.peek(set, row);
    same = row == expected_row(set);
    expect_true(same, $sformatf("%s: state row of set %0d %s is %0h, the model gives %0h (%s)", name, set, when, row,
                                expected_row(set), model.describe_set(set)));
  endtask

  task round(int unsigned kind, bit hit_first);
    bit [39:0] lines[$];
    int unsigned set;
    int unsigned way;
    int unsigned bits[$];
    bit same;
    string what;

    // Give the set an order other than way order
    set = fresh_set();
    for (int unsigned i = 0; i < env.ways / 2; i++) begin
      lines.push_back(fresh_line(set));
      read_alone(lines[i]);
      if (i % 2 == 0) read_alone(lines[i]);
    end
    wait_quiet();
    compare_row(set, "before the flips", same);
    if (!same) return;

    // Pick two bits whose flips keep the parity
    way = 4 * $urandom_range(env.ways / 4 - 1) + $urandom_range(3);
    case (kind)
      0: begin
        bits = '{2 * way, 2 * env.ways};
        what = "a position bit and the counter bit";
      end
      1: begin
        bits = '{2 * way, 2 * way + 1};
        what = "both position bits of one way";
      end
      2: begin
        bits = '{2 * way + $urandom_range(1), 2 * ((way + 4) % env.ways) + $urandom_range(1)};
        what = "a position bit in two groups";
      end
      default: begin
        bits = '{2 * way + 1, 2 * env.ways + group_bits};
        what = "a position bit and the parity bit";
      end
    endcase
    foreach (bits[i]) state_ram.flip_bit(set, bits[i]);
    model.corrupt[set] = 1;

    // The next op in the set finds the error and resets the set before its own update
    if (hit_first) read_alone(lines[$urandom_range(lines.size() - 1)]);
    else read_alone(fresh_line(set));
    expect_true(!model.corrupt.exists(set), $sformatf("%s: set %0d still marked corrupted", name, set));
    for (int unsigned i = 0; i < env.ways / 2; i++) begin
      if ($urandom_range(1)) read_alone(lines[$urandom_range(lines.size() - 1)]);
      else read_alone(fresh_line(set));
    end
    wait_quiet();
    compare_row(set, $sformatf("after flipping %s", what), same);
    akg_report::info($sformatf("%s: flipped %s (bits %p) of set %0d, first access a %s", name, what, bits, set,
                               hit_first ? "hit" : "miss"));
  endtask

  virtual task body();
    bit [AKG_RAM_MAX_W-1:0] row;
    int unsigned errors_before;
    model.strict = 1;
    group_bits = env.ways == 16 ? 2 : 1;
    state_ram = ram("u_repl.u_state_ram");
    if (state_ram == null) return;
    expect_true(state_ram.width == 2 * env.ways + group_bits + 1,
                $sformatf("%s: state RAM is %0d bits wide, expected %0d", name, state_ram.width,
                          2 * env.ways + group_bits + 1));

    // Take the parity sense from a row in way order
    state_ram.peek(fresh_set(), row);
    odd_parity = row[2*env.ways+group_bits];
    errors_before = model.state_errors;
    for (int unsigned kind = 0; kind < 4; kind++) begin
      round(kind, 1);
      round(kind, 0);
    end
    expect_true(model.state_errors - errors_before == 8,
                $sformatf("%s: %0d state errors reported for 8 corrupted sets", name, model.state_errors - errors_before));
    expect_all_committed();
    summary();
  endtask
endclass

// A miss in the cycles around the fill that frees the only permitted bottom way
class akg_test_fill_release_race extends akg_repl_test;
  function new(akg_env env);
    super.new(env);
    name = "fill_release_race";
  endfunction

  task round(int unsigned delay);
    akg_axi_burst first;
    akg_axi_burst second;
    longint unsigned allocations_before;
    longint unsigned late_before;
    int unsigned set;
    set = fresh_set();

    // Reserve the bottom way of group 0 with a held fetch
    env.mem.hold_reads = 1;
    first = line_op(0, fresh_line(set), 1, 0);
    send_predicted(first);
    idle(30);

    // Release the fetch and miss in the set a given number of cycles later
    allocations_before = model.allocations;
    late_before = model.late_releases;
    env.mem.hold_reads = 0;
    idle(delay);
    second = line_op(0, fresh_line(set), 2, 0);
    expect_ops(second);
    send(second);
    env.axi.wait_done(first, 20000);
    env.axi.wait_done(second, 20000);
    wait_quiet();
    if (model.late_releases != late_before)
      akg_report::info($sformatf("%s: miss sent %0d cycles after the release passed over the way the fill freed",
                                 name, delay));
    else
      akg_report::debug($sformatf("%s: miss sent %0d cycles after the release %s", name, delay,
                                  model.allocations > allocations_before ? "allocated" : "went without allocation"));
  endtask

  virtual task body();
    model.strict = 1;
    env.mem.fixed_latency = 8;
    set_mask(0, 4'b0001);
    for (int unsigned delay = 0; delay < 40; delay++) round(delay);
    restore_masks();
    expect_all_committed();
    summary();
  endtask
endclass

// Return the replacement test of the given name, or null
function automatic akg_test akg_create_repl_test(string name, akg_env env);
  akg_test_repl_predict repl_predict;
  akg_test_scan_resist scan_resist;
  akg_test_scan_resist_pipelined scan_resist_pipelined;
  akg_test_scan_fixed_orders scan_fixed_orders;
  akg_test_narrow_stream narrow_stream;
  akg_test_hit_bottom_race hit_bottom_race;
  akg_test_no_group_available no_group_available;
  akg_test_miss_limits miss_limits;
  akg_test_full_write_back full_write_back;
  akg_test_error_fill_clean_victim error_fill_clean_victim;
  akg_test_state_double_flip state_double_flip;
  akg_test_fill_release_race fill_release_race;
  case (name)
    "repl_predict": begin repl_predict = new(env); return repl_predict; end
    "narrow_stream": begin narrow_stream = new(env); return narrow_stream; end
    "hit_bottom_race": begin hit_bottom_race = new(env); return hit_bottom_race; end
    "no_group_available": begin no_group_available = new(env); return no_group_available; end
    "miss_limits": begin miss_limits = new(env); return miss_limits; end
    "full_write_back": begin full_write_back = new(env); return full_write_back; end
    "error_fill_clean_victim": begin error_fill_clean_victim = new(env); return error_fill_clean_victim; end
    "state_double_flip": begin state_double_flip = new(env); return state_double_flip; end
    "fill_release_race": begin fill_release_race = new(env); return fill_release_race; end
    "scan_resist": begin scan_resist = new(env); return scan_resist; end
    "scan_resist_pipelined": begin scan_resist_pipelined = new(env); return scan_resist_pipelined; end
    "scan_fixed_orders": begin scan_fixed_orders = new(env); return scan_fixed_orders; end
    default: return null;
  endcase
endfunction
