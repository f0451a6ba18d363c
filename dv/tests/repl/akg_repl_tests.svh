// Replacement and miss-handling tests

class akg_repl_test extends akg_model_case_test;
  akg_repl_model model;
  bit [3:0] masks[];

  function new(akg_env env);
    super.new(env);
    model = new(env.ways, env.sets, env.mshrs, env.wbufs, env.parts);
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

  // Check that every expected op committed
  function void expect_all_committed();
    expect_true(model.expected.size() == 0,
                $sformatf("%s: %0d expected ops never committed", name, model.expected.size()));
  endfunction

  function void summary();
    akg_report::info($sformatf("%s: model checked %0d outcomes (%0d hits, %0d misses, %0d fills, %0d replays)", name,
                               model.checked, model.hits, model.misses, model.fills, model.replays));
    if (model.late_releases != 0)
      akg_report::info($sformatf("%s: %0d misses served without allocation within three cycles of a fill that freed their victim",
                                 name, model.late_releases));
  endfunction

  // Print a figure that has no target
  function void report_figure(string what, real figure, string unit);
    $display("make test: %s %0.2f %s (no target)", what, figure, unit);
  endfunction
endclass

// Random single-outstanding traffic with every outcome predicted
class akg_test_repl_predict extends akg_repl_test;
  int unsigned requests = 1500;
  int unsigned pool_sets[$];
  int unsigned tags_per_set;

  function new(akg_env env);
    super.new(env);
    name = "repl_predict";
  endfunction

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

  function akg_axi_burst random_request();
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

  virtual task body();
    akg_axi_burst b;
    int unsigned base;
    model.strict = 1;
    tags_per_set = env.ways + env.ways / 2;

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
      if (n % 250 == 249) summary();
    end
    expect_all_committed();
    restore_masks();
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
  int unsigned sets_used = 8;
  int unsigned passes = 40;
  int unsigned warm_passes = 4;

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

  // Run the pattern and return the share of working-set accesses after warm-up that hit, in percent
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
    model.strict = !pipelined;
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
    measure_pattern(VISIT_FIXED_PAIRS, 0, share);
    report_figure($sformatf("scan resistance, fixed pairs, one outstanding, %s build, working-set hits", build_name()),
                  share, "%");
    measure_pattern(VISIT_FIXED_SWEEPS, 0, share);
    report_figure($sformatf("scan resistance, fixed sweeps, one outstanding, %s build, working-set hits", build_name()),
                  share, "%");
    summary();
  endtask
endclass

// Return the replacement test of the given name, or null
function automatic akg_test akg_create_repl_test(string name, akg_env env);
  akg_test_repl_predict repl_predict;
  akg_test_scan_resist scan_resist;
  akg_test_scan_resist_pipelined scan_resist_pipelined;
  akg_test_scan_fixed_orders scan_fixed_orders;
  case (name)
    "repl_predict": begin repl_predict = new(env); return repl_predict; end
    "scan_resist": begin scan_resist = new(env); return scan_resist; end
    "scan_resist_pipelined": begin scan_resist_pipelined = new(env); return scan_resist_pipelined; end
    "scan_fixed_orders": begin scan_fixed_orders = new(env); return scan_fixed_orders; end
    default: return null;
  endcase
endfunction
