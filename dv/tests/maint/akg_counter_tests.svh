// Partition counters under pipelined traffic

class akg_test_counters_pipelined extends akg_repl_test;
  localparam bit [11:0] FLT_STATUS = 12'h0C0;
  localparam bit [11:0] FLT_CLEAR = 12'h0C4;

  int unsigned rounds = 10;
  int unsigned requests = 300;
  int unsigned pool_sets[$];
  int unsigned tags_per_set;
  akg_flt_scoreboard flt_scoreboard;

  // Bursts and write-backs since the last check
  akg_axi_burst sent[$];
  int unsigned log_mark = 0;
  int unsigned aw_mark = 0;
  int unsigned write_error_mark = 0;

  // Outcomes seen over the whole run
  int unsigned outcome_total[akg_outcome_e];
  int unsigned evict_total = 0;
  int unsigned wback_total = 0;
  int unsigned malformed_total = 0;

  function new(akg_env env);
    super.new(env);
    name = "counters_pipelined";

    // Expect SLVERR on the lines the failed-line table refuses
    flt_scoreboard = new(env.mem, env.parts, model);
    foreach (env.monitor.listeners[i])
      if (env.monitor.listeners[i] == env.scoreboard) env.monitor.listeners[i] = flt_scoreboard;
    env.scoreboard = flt_scoreboard;
  endfunction

  function bit [39:0] pool_line();
    return env.line_addr(32'h60 + $urandom_range(tags_per_set - 1), pool_sets[$urandom_range(pool_sets.size() - 1)]);
  endfunction

  // Line operations a well-formed burst commits, in issue order
  function int unsigned line_ops(akg_axi_burst b);
    int unsigned ops;
    bit [33:0] line;
    if (b.check_addr(env.parts) != BAD_NONE) return 0;
    if (b.write && b.check_wlast() != BAD_NONE) return 0;
    if (b.burst == BURST_FIXED) return 1;
    ops = 1;
    line = b.beat_addr(0) >> 6;
    for (int unsigned i = 1; i < b.beats(); i++) begin
      if (b.beat_addr(i) >> 6 != line) ops++;
      line = b.beat_addr(i) >> 6;
    end
    return ops;
  endfunction

  function akg_axi_burst random_request(int unsigned malformed_pct);
    akg_axi_burst b;
    bit [39:0] addr;
    int unsigned kind;
    int unsigned part;
    akg_bad_e bad[$];
    part = $urandom_range(env.parts - 1);
    addr = pool_line();

    // Malformed burst in a pool set, which must count nothing. Its tag is never used by the
    // well-formed traffic, because the commit monitor cannot tell a cancelled op from a hit.
    if ($urandom_range(99) < malformed_pct) begin
      addr = env.line_addr(32'h20 + $urandom_range(7), pool_sets[$urandom_range(pool_sets.size() - 1)]);
      bad = '{BAD_CROSS_4K, BAD_WRAP_LEN, BAD_BURST_RSVD, BAD_OVERSIZE, BAD_FIXED_LONG};
      if (env.parts < 4) bad.push_back(BAD_PART);
      kind = $urandom_range(1);
      if (kind == 1) begin
        bad.push_back(BAD_WLAST_EARLY);
        bad.push_back(BAD_WLAST_LATE);
      end
      b = malformed(kind, bad[$urandom_range(bad.size() - 1)], addr);
      if (b.bad != BAD_PART) b.user = 5'(part);
      return b;
    end

    kind = $urandom_range(99);
    if (kind < 35) b = line_op(0, addr, -1, part);
    else if (kind < 50) b = make(0, addr + 40'($urandom_range(63)), 0, $urandom_range(5), BURST_INCR, -1, part);
    else if (kind < 62) b = line_op(1, addr, -1, part);
    else if (kind < 77) b = make(1, addr + 40'(8 * $urandom_range(7)), $urandom_range(3), 3, BURST_INCR, -1, part);
    else if (kind < 90) begin
      // Stash write naming another partition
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

  task send_counted(akg_axi_burst b);
    if (b.write && b.bad == BAD_NONE) note_write(b);
    if (b.bad != BAD_NONE) malformed_total++;
    sent.push_back(b);
    send(b);
  endtask

  // Random traffic with many requests open, and now and then a read right behind a request to the
  // same line, so that misses merge and evicted lines are forwarded
  task traffic(int unsigned count, int unsigned malformed_pct);
    akg_axi_burst b;
    akg_axi_burst follow;
    for (int unsigned n = 0; n < count; n++) begin
      b = random_request(malformed_pct);
      send_counted(b);
      if (b.bad == BAD_NONE && $urandom_range(3) == 0) begin
        follow = line_op(0, b.addr, -1, $urandom_range(env.parts - 1));
        send_counted(follow);
      end
      if ($urandom_range(9) == 0) idle($urandom_range(30));
      while (env.axi.pending() > 40) idle(1);
    end
  endtask

  // Make memory refuse every write of a few pool lines, so that their evictions fail twice
  function void mark_refusing(int unsigned count);
    bit [39:0] line;
    for (int unsigned i = 0; i < count; i++) begin
      line = pool_line();
      env.mem.b_error_line[line[39:6]] = RESP_SLVERR;
    end
  endfunction

  task read_counter(bit [11:0] addr, output bit [31:0] value);
    bit slverr;
    env.apb.read(addr, value, slverr);
    expect_true(!slverr, $sformatf("%s: counter read of %03h answered PSLVERR", name, addr));
  endtask

  // Compare every counter with the outcomes committed since the last check, then clear it
  task check_counters(string when);
    longint unsigned hit[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned miss[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned evict[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned wback[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned ops[AKG_SLC_CNT_MAX_PARTS];
    bit [33:0] malformed_lines[bit [33:0]];
    bit [33:0] lines[$];
    bit [31:0] value[4];
    int unsigned killed;
    int unsigned stray;
    int unsigned throughs;
    int unsigned aws;
    int unsigned retries;
    int unsigned wback_sum;
    akg_outcome_rec rec;
    bit slverr;

    foreach (hit[p]) begin
      hit[p] = 0;
      miss[p] = 0;
      evict[p] = 0;
      wback[p] = 0;
      ops[p] = 0;
    end

    // Line operations sent per requester, and the lines of malformed bursts
    foreach (sent[i]) begin
      ops[sent[i].user[1:0]] += line_ops(sent[i]);
      if (sent[i].bad != BAD_NONE) begin
        sent[i].lines(lines);
        foreach (lines[k]) malformed_lines[lines[k]] = lines[k];
      end
    end

    // Count the committed outcomes as the Counters section of the Specification assigns them
    killed = 0;
    stray = 0;
    throughs = 0;
    for (int unsigned i = log_mark; i < model.log.size(); i++) begin
      rec = model.log[i];
      if (!outcome_total.exists(rec.outcome)) outcome_total[rec.outcome] = 0;
      outcome_total[rec.outcome]++;
      case (rec.outcome)
        OUT_HIT: hit[rec.part]++;
        OUT_ALLOC, OUT_NOALLOC, OUT_MERGE, OUT_FORWARD, OUT_REFUSED: miss[rec.part]++;
        default: begin
          killed++;
          if (!malformed_lines.exists(rec.line)) stray++;
        end
      endcase
      if (rec.outcome == OUT_NOALLOC && rec.write) throughs++;
      if (rec.outcome == OUT_ALLOC && rec.victim_valid) begin
        evict[rec.part]++;
        evict_total++;
      end
      if (rec.outcome == OUT_ALLOC && rec.victim_written) begin
        wback[rec.part]++;
        wback_total++;
      end
    end
    log_mark = model.log.size();
    expect_true(stray == 0, $sformatf("%s: %0d ops %s committed with no outcome outside malformed bursts", name, stray,
                                      when));

    // Compare with the registers
    wback_sum = 0;
    for (int unsigned p = 0; p < env.parts; p++) begin
      read_counter(AKG_SLC_CNT_HIT_OFFSET(p), value[0]);
      read_counter(AKG_SLC_CNT_MISS_OFFSET(p), value[1]);
      read_counter(AKG_SLC_CNT_EVICT_OFFSET(p), value[2]);
      read_counter(AKG_SLC_CNT_WBACK_OFFSET(p), value[3]);
      akg_report::info($sformatf("%s: %s partition %0d HIT %0d MISS %0d EVICT %0d WBACK %0d, expected %0d %0d %0d %0d, %0d line operations sent",
                                 name, when, p, value[0], value[1], value[2], value[3], hit[p], miss[p], evict[p],
                                 wback[p], ops[p]));
      expect_true(value[0] == 32'(hit[p]), $sformatf("%s: %s HIT%0d reads %0d, %0d hits committed", name, when, p,
                                                     value[0], hit[p]));
      expect_true(value[1] == 32'(miss[p]), $sformatf("%s: %s MISS%0d reads %0d, %0d misses committed", name, when, p,
                                                      value[1], miss[p]));
      expect_true(value[2] == 32'(evict[p]),
                  $sformatf("%s: %s EVICT%0d reads %0d, %0d allocations replaced a valid line", name, when, p,
                            value[2], evict[p]));
      expect_true(value[3] == 32'(wback[p]),
                  $sformatf("%s: %s WBACK%0d reads %0d, %0d allocations wrote a dirty victim back", name, when, p,
                            value[3], wback[p]));
      expect_true(longint'(value[0]) + longint'(value[1]) == ops[p],
                  $sformatf("%s: %s partition %0d HIT %0d + MISS %0d, expected one count for each of %0d line operations",
                            name, when, p, value[0], value[1], ops[p]));
      wback_sum += value[3];
    end

    // Every write to memory is a counted write-back, a write-through or the retry of a refused
    // eviction
    aws = wback_line.size() - aw_mark;
    retries = 0;
    for (int unsigned i = write_error_mark; i < env.mem.write_errors.size(); i++) retries++;
    expect_true(aws >= wback_sum + throughs && aws <= wback_sum + throughs + retries,
                $sformatf("%s: %s memory took %0d writes, expected %0d write-backs and %0d write-throughs, and up to %0d retries",
                          name, when, aws, wback_sum, throughs, retries));
    aw_mark = wback_line.size();
    write_error_mark = env.mem.write_errors.size();
    akg_report::info($sformatf("%s: %s %0d ops of malformed bursts committed nothing", name, when, killed));

    // Start the next window from zero
    for (int unsigned p = 0; p < env.parts; p++) begin
      env.apb.write(AKG_SLC_CNT_HIT_OFFSET(p), 32'h0, slverr);
      env.apb.write(AKG_SLC_CNT_MISS_OFFSET(p), 32'h0, slverr);
      env.apb.write(AKG_SLC_CNT_EVICT_OFFSET(p), 32'h0, slverr);
      env.apb.write(AKG_SLC_CNT_WBACK_OFFSET(p), 32'h0, slverr);
    end
    sent.delete();
  endtask

  // Drain the traffic and let every write-back finish before the counters are read
  task quiet_point();
    env.drain();
    wait_quiet();
    idle(8);
  endtask

  task clear_failed_lines();
    bit slverr;
    env.mem.b_error_line.delete();
    quiet_point();
    env.apb.write(FLT_CLEAR, 32'h10F, slverr);
    model.flt_clear(4'hF, 1);
  endtask

  virtual task body();
    int unsigned base;
    bit [3:0] mask;
    model.strict = 0;
    model.keep_log = 1;
    model.log.delete();
    watch_memory();
    tags_per_set = env.ways + env.ways / 2;
    env.mem.min_latency = 20;
    env.mem.max_latency = 120;

    // Pick pairs of neighbouring sets, so that two-line bursts stay in the pool
    while (pool_sets.size() < 6) begin
      bit taken;
      base = 2 * $urandom_range(env.sets / 2 - 1);
      taken = 0;
      foreach (pool_sets[k]) if (pool_sets[k] == base) taken = 1;
      if (taken) continue;
      pool_sets.push_back(base);
      pool_sets.push_back(base + 1);
    end
    check_counters("after reset");

    for (int unsigned round = 0; round < rounds; round++) begin
      // Give each partition its groups, with one empty mask in some rounds
      for (int unsigned p = 0; p < env.parts; p++) begin
        mask = 4'($urandom) & 4'(all_groups());
        if (round % 3 == 0 || mask == 0) mask = 4'(all_groups());
        if (round % 3 == 2 && p == round % env.parts) mask = 0;
        set_mask(p, mask);
      end

      // Refused write-backs fill the failed-line table in every other round
      if (round % 2 == 1) mark_refusing(3);
      traffic(requests, round >= 2 ? 5 : 0);
      quiet_point();
      check_counters($sformatf("after round %0d", round));
      if (round % 2 == 1) begin
        clear_failed_lines();
        check_counters($sformatf("after clearing the failed lines of round %0d", round));
      end
      summary();
    end
    restore_masks();

    akg_report::info($sformatf("%s: outcomes %0d hits, %0d allocations, %0d without allocation, %0d merges, %0d forwards, %0d refused, %0d with no outcome",
                               name, outcome_total.exists(OUT_HIT) ? outcome_total[OUT_HIT] : 0,
                               outcome_total.exists(OUT_ALLOC) ? outcome_total[OUT_ALLOC] : 0,
                               outcome_total.exists(OUT_NOALLOC) ? outcome_total[OUT_NOALLOC] : 0,
                               outcome_total.exists(OUT_MERGE) ? outcome_total[OUT_MERGE] : 0,
                               outcome_total.exists(OUT_FORWARD) ? outcome_total[OUT_FORWARD] : 0,
                               outcome_total.exists(OUT_REFUSED) ? outcome_total[OUT_REFUSED] : 0,
                               outcome_total.exists(OUT_KILLED) ? outcome_total[OUT_KILLED] : 0));
    akg_report::info($sformatf("%s: %0d evictions of valid lines, %0d written back, %0d malformed bursts", name,
                               evict_total, wback_total, malformed_total));
  endtask
endclass

// Return the counter test of the given name, or null
function automatic akg_test akg_create_counter_test(string name, akg_env env);
  akg_test_counters_pipelined counters_pipelined;
  case (name)
    "counters_pipelined": begin counters_pipelined = new(env); return counters_pipelined; end
    default: return null;
  endcase
endfunction
