// Partition counters for refusals, tag errors and maintenance write-backs

class akg_test_counters_events extends akg_test_counters_pipelined;
  localparam bit [11:0] MAINT_CMD = 12'h020;
  localparam bit [11:0] MAINT_STATUS = 12'h024;
  localparam bit [11:0] MAINT_BASE_LO = 12'h028;
  localparam bit [11:0] MAINT_BASE_HI = 12'h02C;
  localparam bit [11:0] MAINT_LINES = 12'h030;

  // Sets kept out of the traffic pool
  bit reserved[int unsigned];

  // Sets holding a way whose tag has both copies bad
  bit tag_set[int unsigned];
  bit [33:0] tag_lines[$];
  bit [33:0] broken_lines[$];
  int unsigned tag_scan = 0;
  bit tag_watch = 0;

  // Totals for the report
  int unsigned overflow_refusals = 0;
  int unsigned tag_refusals = 0;
  int unsigned maint_wbacks = 0;
  longint unsigned step_mark = 0;

  function new(akg_env env);
    super.new(env);
    name = "counters_events";
  endfunction

  function int unsigned spare_set();
    int unsigned set;
    do set = $urandom_range(env.sets - 1);
    while (reserved.exists(set) || set inside {pool_sets});
    reserved[set] = 1;
    return set;
  endfunction

  // Reserve a run of consecutive spare sets and return the first
  function int unsigned first_of_run(int unsigned count);
    int unsigned set;
    bit free;
    do begin
      set = $urandom_range(env.sets - count);
      free = 1;
      for (int unsigned k = 0; k < count; k++) if (reserved.exists(set + k) || (set + k) inside {pool_sets}) free = 0;
    end while (!free);
    for (int unsigned k = 0; k < count; k++) reserved[set + k] = 1;
    return set;
  endfunction

  task apb_write(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    env.apb.write(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: APB write of %03h answered PSLVERR", name, addr));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: APB read of %03h answered PSLVERR", name, addr));
  endtask

  // Send one line operation and wait for it, so the model sees it alone
  task single(bit write, bit [39:0] addr, int unsigned part);
    akg_axi_burst b;
    b = line_op(write, addr, -1, part);
    send_counted(b);
    env.axi.wait_done(b, 20000);
  endtask

  // Compare every counter with the window's commits, then clear it
  task check_events(string when);
    longint unsigned hit[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned miss[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned evict[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned wback[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned ops[AKG_SLC_CNT_MAX_PARTS];
    bit [31:0] value[4];
    int unsigned stray;
    int unsigned throughs;
    int unsigned refusals;
    int unsigned tag_window;
    int unsigned front_wbacks;
    int unsigned aws;
    int unsigned retries;
    int unsigned wback_sum;
    akg_outcome_rec rec;

    foreach (hit[p]) begin
      hit[p] = 0;
      miss[p] = 0;
      evict[p] = 0;
      wback[p] = 0;
      ops[p] = 0;
    end
    foreach (sent[i]) ops[sent[i].user[1:0]] += line_ops(sent[i]);

    // Count the committed outcomes as the Counters section of the Specification assigns them
    stray = 0;
    throughs = 0;
    refusals = 0;
    tag_window = 0;
    front_wbacks = 0;
    for (int unsigned i = log_mark; i < model.log.size(); i++) begin
      rec = model.log[i];
      case (rec.outcome)
        OUT_HIT: hit[rec.part]++;
        OUT_ALLOC, OUT_NOALLOC, OUT_MERGE, OUT_FORWARD: miss[rec.part]++;
        OUT_REFUSED: begin
          miss[rec.part]++;
          refusals++;
        end
        default: begin
          // A miss in a set with a bad tag is answered SLVERR at commit and shows no outcome
          if (tag_set.exists(model.set_of(rec.line))) begin
            miss[rec.part]++;
            tag_window++;
          end else stray++;
        end
      endcase
      if (rec.outcome == OUT_NOALLOC && rec.write) throughs++;
      if (rec.outcome == OUT_ALLOC && rec.victim_valid) evict[rec.part]++;
      if (rec.outcome == OUT_ALLOC && rec.victim_written) begin
        wback[rec.part]++;
        front_wbacks++;
      end
    end
    log_mark = model.log.size();
    expect_true(stray == 0, $sformatf("%s: %0d ops %s committed with no outcome", name, stray, when));

    aws = wback_line.size() - aw_mark;
    retries = env.mem.write_errors.size() - write_error_mark;
    overflow_refusals += refusals;
    tag_refusals += tag_window;
    akg_report::info($sformatf("%s: %s %0d refusals, %0d tag refusals, %0d write-backs, %0d write-throughs, %0d memory writes",
                               name, when, refusals, tag_window, front_wbacks, throughs, aws));

    // Compare with the registers
    wback_sum = 0;
    for (int unsigned p = 0; p < env.parts; p++) begin
      read_counter(AKG_SLC_CNT_HIT_OFFSET(p), value[0]);
      read_counter(AKG_SLC_CNT_MISS_OFFSET(p), value[1]);
      read_counter(AKG_SLC_CNT_EVICT_OFFSET(p), value[2]);
      read_counter(AKG_SLC_CNT_WBACK_OFFSET(p), value[3]);
      akg_report::info($sformatf("%s: %s partition %0d HIT %0d MISS %0d EVICT %0d WBACK %0d, expected %0d %0d %0d %0d",
                                 name, when, p, value[0], value[1], value[2], value[3], hit[p], miss[p], evict[p],
                                 wback[p]));
      expect_true(value[0] == 32'(hit[p]), $sformatf("%s: %s HIT%0d reads %0d, expected %0d", name, when, p, value[0],
                                                     hit[p]));
      expect_true(value[1] == 32'(miss[p]), $sformatf("%s: %s MISS%0d reads %0d, expected %0d", name, when, p,
                                                      value[1], miss[p]));
      expect_true(value[2] == 32'(evict[p]), $sformatf("%s: %s EVICT%0d reads %0d, expected %0d", name, when, p,
                                                       value[2], evict[p]));
      expect_true(value[3] == 32'(wback[p]), $sformatf("%s: %s WBACK%0d reads %0d, expected %0d", name, when, p,
                                                       value[3], wback[p]));
      expect_true(longint'(value[0]) + longint'(value[1]) == ops[p],
                  $sformatf("%s: %s partition %0d HIT %0d + MISS %0d, expected one count for each of %0d line operations",
                            name, when, p, value[0], value[1], ops[p]));
      wback_sum += value[3];
    end
    expect_true(aws >= wback_sum + throughs && aws <= wback_sum + throughs + retries,
                $sformatf("%s: %s memory took %0d writes, expected %0d write-backs, %0d write-throughs and up to %0d retries",
                          name, when, aws, wback_sum, throughs, retries));
    aw_mark = wback_line.size();
    write_error_mark = env.mem.write_errors.size();

    // Start the next window from zero
    for (int unsigned p = 0; p < env.parts; p++) begin
      apb_write(AKG_SLC_CNT_HIT_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_MISS_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_EVICT_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_WBACK_OFFSET(p), 0);
    end
    sent.delete();
  endtask

  // Fill the failed-line table and overflow it, one request at a time. Five lines of a spare
  // set are written, then pushed out by read misses while memory refuses every write of them.
  task overflow_table();
    bit [39:0] lines[$];
    bit [31:0] status;
    int unsigned set;
    int unsigned failed;
    int unsigned tries;
    set = spare_set();
    for (int unsigned i = 0; i < 5; i++) begin
      lines.push_back(env.line_addr(32'h400 + i, set));
      env.mem.b_error_line[lines[i][39:6]] = RESP_SLVERR;
      single(1, lines[i], $urandom_range(env.parts - 1));
    end
    tries = 0;
    do begin
      single(0, env.line_addr(32'h500 + tries, set), $urandom_range(env.parts - 1));
      idle(300);
      failed = 0;
      foreach (lines[i]) if (model.failed_entry(lines[i][39:6]) >= 0) failed++;
      tries++;
    end while (!model.flt_overflow && tries < 8 * env.ways);
    wait_quiet();
    apb_read(FLT_STATUS, status);
    akg_report::info($sformatf("%s: %0d read misses overflowed the failed-line table, FLT_STATUS %08h", name, tries,
                               status));
    expect_true(model.flt_overflow && failed == 4 && status[8] && status[3:0] == 4'hF,
                $sformatf("%s: FLT_STATUS %08h with %0d lines in the model's table after %0d misses, expected a full table and OVERFLOW",
                          name, status, failed, tries));
  endtask

  // Break both tag copies of one clean line in each of a few spare sets
  task break_tags(int unsigned count);
    akg_ram_access ram_model;
    akg_repl_set state;
    bit [39:0] addr;
    int unsigned set;
    int unsigned first;
    int unsigned second;
    int way;
    for (int unsigned k = 0; k < count; k++) begin
      set = spare_set();
      for (int unsigned i = 0; i < 3; i++) single(0, env.line_addr(32'h600 + i, set), 0);
      wait_quiet();

      // Pick a line that is still resident, as a small build's third miss replaces the first
      do begin
        addr = env.line_addr(32'h600 + $urandom_range(2), set);
        way = model.lookup(addr[39:6]);
      end while (way < 0);
      ram_model = ram(tag_ram(way));
      if (ram_model == null) continue;
      for (int copy = 0; copy < 2; copy++) begin
        first = $urandom_range(tag_entry_width() - 1);
        do second = $urandom_range(tag_entry_width() - 1); while (second == first);
        ram_model.flip_bit(set, copy * tag_entry_width() + first);
        ram_model.flip_bit(set, copy * tag_entry_width() + second);
      end

      // The way holds no line the model may hit from now on
      state = model.set_state(set);
      state.valid[way] = 0;
      state.dirty[way] = 0;
      tag_set[set] = 1;
      broken_lines.push_back(addr[39:6]);
      for (int unsigned i = 0; i < 3; i++) tag_lines.push_back(env.line_addr(32'h600 + i, set) >> 6);
      for (int unsigned i = 3; i < 6; i++) tag_lines.push_back(env.line_addr(32'h600 + i, set) >> 6);
      akg_report::info($sformatf("%s: both tag copies of way %0d of set %0d broken, line %010h", name, way, set, addr));
    end
  endtask

  // Answer SLVERR for every op that a bad tag refused, before its response comes
  task watch_tag_refusals();
    fork
      forever begin
        idle(1);
        if (!tag_watch) begin
          tag_scan = model.log.size();
          continue;
        end
        for (int unsigned i = tag_scan; i < model.log.size(); i++)
          if (model.log[i].outcome == OUT_KILLED && tag_set.exists(model.set_of(model.log[i].line)))
            model.refused.push_back('{model.log[i].line, model.log[i].write});
        tag_scan = model.log.size();
      end
    join_none
  endtask

  // Requests to the sets with bad tags among the pool traffic. Each set first gets three misses
  // together, the broken line and two lines it never held, because the first lookup of the set
  // invalidates the bad way whether it hits or not. Other requests to these sets wait until the
  // misses are answered, and then every line gets at most one request open at a time.
  task tag_traffic(int unsigned count);
    akg_axi_burst open[$];
    akg_axi_burst b;
    bit [33:0] line;
    bit [33:0] misses[$];
    bit busy;
    foreach (broken_lines[k]) begin
      idle($urandom_range(150, 20));
      misses = '{broken_lines[k], (env.line_addr(32'h603, model.set_of(broken_lines[k])) >> 6),
                 (env.line_addr(32'h604, model.set_of(broken_lines[k])) >> 6)};
      foreach (misses[i]) begin
        b = line_op($urandom_range(3) == 0, {misses[i], 6'd0}, -1, $urandom_range(env.parts - 1));
        send_counted(b);
        open.push_back(b);
      end
    end
    foreach (open[i]) env.axi.wait_done(open[i], 50000);
    for (int unsigned n = 0; n < count; n++) begin
      line = tag_lines[$urandom_range(tag_lines.size() - 1)];
      busy = 0;
      foreach (open[i]) if (!open[i].done && open[i].addr[39:6] == line) busy = 1;
      if (!busy) begin
        b = line_op($urandom_range(3) == 0, {line, 6'd0}, -1, $urandom_range(env.parts - 1));
        send_counted(b);
        open.push_back(b);
      end
      idle($urandom_range(12));
    end
  endtask

  // Start a maintenance command and wait for MAINT_STATUS.DONE
  task command(int unsigned op, int unsigned scope, int unsigned part, bit [39:0] base, int unsigned lines);
    bit [31:0] status;
    int unsigned waited;
    apb_write(MAINT_STATUS, 32'h2);
    apb_write(MAINT_BASE_LO, base[31:0]);
    apb_write(MAINT_BASE_HI, 32'(base[39:32]));
    apb_write(MAINT_LINES, 32'(lines));
    model.maint_begin(op, scope, part, base[39:6], lines);
    apb_write(MAINT_CMD, AKG_SLC_MAINT_CMD(op, scope, part));
    waited = 0;
    do begin
      idle(50);
      waited += 50;
      apb_read(MAINT_STATUS, status);
    end while (!status[1] && waited < 200000);
    expect_true(status[1], $sformatf("%s: command %0d of scope %0d still busy after %0d cycles", name, op, scope,
                                     waited));
    model.maint_end();
    akg_report::info($sformatf("%s: command %0d of scope %0d for partition %0d done after about %0d cycles", name, op,
                               scope, part, waited));
  endtask

  task clean(int unsigned scope, int unsigned part, bit [39:0] base, int unsigned lines);
    command(AKG_SLC_MAINT_OP_CLEAN, scope, part, base, lines);
  endtask

  task clean_invalidate(int unsigned part);
    command(AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, AKG_SLC_MAINT_SCOPE_PART, part, 0, 0);
  endtask

  // Random traffic of every partition but one, which allocates into no group of that partition
  task other_traffic(int unsigned count, int unsigned skip);
    akg_axi_burst b;
    int unsigned others[$];
    for (int unsigned p = 0; p < env.parts; p++) if (p != skip) others.push_back(p);
    for (int unsigned n = 0; n < count; n++) begin
      b = random_request(0);
      if (b.user[1:0] == skip) b.user[1:0] = 2'(others[$urandom_range(others.size() - 1)]);
      if (b.write && b.user[2] && b.user[4:3] == skip) b.user[4:3] = 2'(others[$urandom_range(others.size() - 1)]);
      send_counted(b);
      if ($urandom_range(9) == 0) idle($urandom_range(30));
      while (env.axi.pending() > 40) idle(1);
    end
  endtask

  // Wait until the requests are answered and memory has taken every write-back
  task settle();
    env.drain();
    do idle(200); while (!env.mem.idle());
  endtask

  // Check a window around a maintenance command. The command's partition has the given counts,
  // every partition has the counts of its committed outcomes, and the command's write-backs add
  // to the WBACK of its partition.
  task check_window(int unsigned part, int unsigned expected[4], string when);
    longint unsigned ops[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned hit[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned miss[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned evict[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned wback[AKG_SLC_CNT_MAX_PARTS];
    bit [31:0] value[4];
    string names[4] = '{"HIT", "MISS", "EVICT", "WBACK"};
    int unsigned aws;
    int unsigned retries;
    int unsigned others;
    int unsigned stray;
    int unsigned throughs;
    int unsigned steps;
    int unsigned wback_sum;
    akg_outcome_rec rec;
    foreach (ops[p]) begin
      ops[p] = 0;
      hit[p] = 0;
      miss[p] = 0;
      evict[p] = 0;
      wback[p] = 0;
    end

    // Count the committed outcomes and the command's write-backs
    stray = 0;
    throughs = 0;
    for (int unsigned i = log_mark; i < model.log.size(); i++) begin
      rec = model.log[i];
      case (rec.outcome)
        OUT_HIT: hit[rec.part]++;
        OUT_ALLOC, OUT_NOALLOC, OUT_MERGE, OUT_FORWARD, OUT_REFUSED: miss[rec.part]++;
        default: stray++;
      endcase
      if (rec.outcome == OUT_NOALLOC && rec.write) throughs++;
      if (rec.outcome == OUT_ALLOC && rec.victim_valid) evict[rec.part]++;
      if (rec.outcome == OUT_ALLOC && rec.victim_written) wback[rec.part]++;
    end
    log_mark = model.log.size();
    steps = int'(model.maint_write_backs - step_mark);
    step_mark = model.maint_write_backs;
    wback[part] += steps;
    expect_true(stray == 0, $sformatf("%s: %0d ops %s committed with no outcome", name, stray, when));
    expect_true(steps == expected[3], $sformatf("%s: %s the model saw %0d step write-backs, expected %0d", name, when,
                                                steps, expected[3]));
    foreach (sent[i]) ops[sent[i].user[1:0]] += line_ops(sent[i]);
    aws = wback_line.size() - aw_mark;
    retries = env.mem.write_errors.size() - write_error_mark;
    others = 0;
    wback_sum = 0;
    for (int unsigned p = 0; p < env.parts; p++) begin
      read_counter(AKG_SLC_CNT_HIT_OFFSET(p), value[0]);
      read_counter(AKG_SLC_CNT_MISS_OFFSET(p), value[1]);
      read_counter(AKG_SLC_CNT_EVICT_OFFSET(p), value[2]);
      read_counter(AKG_SLC_CNT_WBACK_OFFSET(p), value[3]);
      akg_report::info($sformatf("%s: %s partition %0d HIT %0d MISS %0d EVICT %0d WBACK %0d, expected %0d %0d %0d %0d, %0d line operations sent",
                                 name, when, p, value[0], value[1], value[2], value[3], hit[p], miss[p], evict[p],
                                 wback[p], ops[p]));
      expect_true(value[0] == 32'(hit[p]), $sformatf("%s: %s HIT%0d reads %0d, expected %0d", name, when, p, value[0],
                                                     hit[p]));
      expect_true(value[1] == 32'(miss[p]), $sformatf("%s: %s MISS%0d reads %0d, expected %0d", name, when, p,
                                                      value[1], miss[p]));
      expect_true(value[2] == 32'(evict[p]), $sformatf("%s: %s EVICT%0d reads %0d, expected %0d", name, when, p,
                                                       value[2], evict[p]));
      expect_true(value[3] == 32'(wback[p]), $sformatf("%s: %s WBACK%0d reads %0d, expected %0d", name, when, p,
                                                       value[3], wback[p]));
      wback_sum += value[3];
      if (p == part) begin
        for (int unsigned k = 0; k < 4; k++)
          expect_true(value[k] == expected[k], $sformatf("%s: %s %s%0d reads %0d, expected %0d", name, when, names[k],
                                                         p, value[k], expected[k]));
      end else begin
        expect_true(longint'(value[0]) + longint'(value[1]) == ops[p],
                    $sformatf("%s: %s partition %0d HIT %0d + MISS %0d, expected one count for each of %0d line operations",
                              name, when, p, value[0], value[1], ops[p]));
        others += value[3];
      end
    end
    expect_true(retries == 0 && aws >= others + expected[3],
                $sformatf("%s: %s memory took %0d writes and refused %0d, expected %0d write-backs of the command and %0d of the traffic",
                          name, when, aws, retries, expected[3], others));
    expect_true(aws == wback_sum + throughs,
                $sformatf("%s: %s memory took %0d writes, expected %0d write-backs and %0d write-throughs", name, when,
                          aws, wback_sum, throughs));
    akg_report::info($sformatf("%s: %s %0d memory writes, %0d write-backs of the command", name, when, aws,
                               expected[3]));
    maint_wbacks += expected[3];
    aw_mark = wback_line.size();
    write_error_mark = env.mem.write_errors.size();
    for (int unsigned p = 0; p < env.parts; p++) begin
      apb_write(AKG_SLC_CNT_HIT_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_MISS_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_EVICT_OFFSET(p), 0);
      apb_write(AKG_SLC_CNT_WBACK_OFFSET(p), 0);
    end
    sent.delete();
  endtask

  // Count the memory writes of the given lines since a point in memory's log
  function int unsigned written(bit [33:0] lines[$], int unsigned since);
    written = 0;
    for (int unsigned i = since; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line inside {lines}) written++;
  endfunction

  // Read each cleaned line, which must still hit, then push it out of group 0 with reads of other
  // lines, each read three more times so that it climbs past the cleaned line. A cleaned line
  // must leave without a write-back.
  task evict_cleaned(bit [33:0] lines[$], int unsigned part, int unsigned tag, string when);
    int unsigned expected[4];
    int unsigned since;
    int unsigned tries;
    bit [39:0] addr;
    expected = '{0, 0, 0, 0};
    since = env.mem.writes.size();
    foreach (lines[i]) begin
      expect_true(model.lookup(lines[i]) >= 0, $sformatf("%s: cleaned line %09h is not resident in the model", name,
                                                         lines[i]));
      single(0, {lines[i], 6'd0}, part);
      expected[0]++;
      tries = 0;
      while (model.lookup(lines[i]) >= 0 && tries < 2 * env.ways) begin
        addr = env.line_addr(tag + tries, model.set_of(lines[i]));
        single(0, addr, part);
        for (int unsigned k = 0; k < 3; k++) single(0, addr, part);
        expected[0] += 3;
        expected[1]++;
        tries++;
      end
      expect_true(model.lookup(lines[i]) < 0, $sformatf("%s: cleaned line %09h still resident after %0d reads", name,
                                                        lines[i], tries));
    end
    settle();
    for (int unsigned i = log_mark; i < model.log.size(); i++)
      if (model.log[i].outcome == OUT_ALLOC && model.log[i].victim_valid) expected[2]++;
    expect_true(written(lines, since) == 0, $sformatf("%s: %0d cleaned lines were written back again %s", name,
                                                      written(lines, since), when));
    check_window(part, expected, when);
  endtask

  // Maintenance write-backs under traffic. The command's partition sends nothing while the
  // command runs. Its mask is cut to group 0 and every other mask leaves group 0 out, so group 0
  // holds only the dirty lines the test writes for the command to clean.
  task maintenance();
    bit [39:0] base;
    bit [33:0] lines[$];
    int unsigned expected[4];
    int unsigned part;
    int unsigned since;
    int unsigned set;
    int unsigned count;
    part = $urandom_range(env.parts - 1);
    for (int unsigned p = 0; p < env.parts; p++) set_mask(p, p == part ? 4'b0001 : 4'(all_groups()) & 4'b1110);

    // Empty group 0 of every set at a quiet point, where every memory write is the command's
    since = env.mem.writes.size();
    clean_invalidate(part);
    settle();
    count = env.mem.writes.size() - since;
    expected = '{0, 0, 0, count};
    check_window(part, expected, "after emptying group 0");

    // A range clean of dirty lines in spare sets
    count = 6;
    set = first_of_run(count);
    base = env.line_addr(32'h700, set);
    for (int unsigned i = 0; i < count; i++) begin
      single(1, base + 40'(64 * i), part);
      lines.push_back(base[39:6] + 34'(i));
    end
    settle();
    expected = '{0, count, 0, 0};
    check_window(part, expected, "after writing the lines to clean by range");
    since = env.mem.writes.size();
    fork
      other_traffic(requests, part);
      begin
        idle(200);
        clean(AKG_SLC_MAINT_SCOPE_RANGE, part, base, count);
      end
    join
    settle();
    expect_true(written(lines, since) == count,
                $sformatf("%s: range clean wrote %0d times to its %0d dirty lines", name, written(lines, since), count));
    expected = '{0, 0, 0, count};
    check_window(part, expected, "after a range clean under traffic");
    evict_cleaned(lines, part, 32'h900, "after evicting the lines cleaned by range");

    // A partition clean of dirty lines in the traffic's own sets
    lines.delete();
    foreach (pool_sets[i]) begin
      single(1, env.line_addr(32'h800, pool_sets[i]), part);
      lines.push_back(env.line_addr(32'h800, pool_sets[i]) >> 6);
    end
    settle();
    expected = '{0, lines.size(), 0, 0};
    check_window(part, expected, "after writing the lines to clean by partition");
    since = env.mem.writes.size();
    fork
      other_traffic(requests, part);
      begin
        idle(200);
        clean(AKG_SLC_MAINT_SCOPE_PART, part, 0, 0);
      end
    join
    settle();
    expect_true(written(lines, since) == lines.size(),
                $sformatf("%s: partition clean wrote %0d times to its %0d dirty lines", name, written(lines, since),
                          lines.size()));
    expected = '{0, 0, 0, lines.size()};
    check_window(part, expected, "after a partition clean under traffic");
    evict_cleaned(lines, part, 32'h980, "after evicting the lines cleaned by partition");
    restore_masks();
  endtask

  virtual task body();
    int unsigned set;
    model.strict = 0;
    model.keep_log = 1;
    model.log.delete();
    watch_memory();
    watch_tag_refusals();
    tags_per_set = env.ways + env.ways / 2;
    env.mem.min_latency = 20;
    env.mem.max_latency = 120;
    while (pool_sets.size() < 6) begin
      bit taken;
      set = 2 * $urandom_range(env.sets / 2 - 1);
      taken = 0;
      foreach (pool_sets[k]) if (pool_sets[k] == set) taken = 1;
      if (taken) continue;
      pool_sets.push_back(set);
      pool_sets.push_back(set + 1);
    end
    check_events("after reset");

    // Warm the pool, so that the traffic below both hits and misses
    traffic(requests, 0);
    quiet_point();
    check_events("after warming the pool");

    // Misses refused while the failed-line table has overflowed, in every partition
    overflow_table();
    check_events("after overflowing the failed-line table");
    traffic(requests, 0);
    quiet_point();
    check_events("with the overflow flag set");
    clear_failed_lines();
    check_events("after clearing the failed-line table");

    // Misses answered SLVERR for a way whose tag copies are both bad
    break_tags(3);
    check_events("after breaking the tags");
    tag_watch = 1;
    fork
      traffic(requests, 0);
      tag_traffic(60);
    join
    quiet_point();
    tag_watch = 0;
    check_events("with bad tags");
    tag_set.delete();
    tag_lines.delete();

    // Maintenance write-backs under traffic
    maintenance();

    akg_report::info($sformatf("%s: %0d misses refused for the overflow, %0d for bad tags, %0d maintenance write-backs",
                               name, overflow_refusals, tag_refusals, maint_wbacks));
    expect_true(overflow_refusals > 0 && tag_refusals >= 3 && maint_wbacks >= 12,
                $sformatf("%s: not every event was reached", name));
  endtask
endclass

// Return the counter event test of the given name, or null
function automatic akg_test akg_create_counter_event_test(string name, akg_env env);
  akg_test_counters_events counters_events;
  case (name)
    "counters_events": begin counters_events = new(env); return counters_events; end
    default: return null;
  endcase
endfunction
