// More requests that meet

class akg_meet2_test extends akg_maint_meet_test;
  function new(akg_env env);
    super.new(env);
  endfunction

  // Clean the ways of one group through partition 0's mask and return the lines written back
  task clean_group(int unsigned group, output bit [33:0] lines[$]);
    int unsigned mark;
    longint unsigned done_edge;
    lines.delete();
    reg_write(AKG_SLC_GMASK_OFFSET(0), 32'(1 << group));
    maint_prepare(0, 0);
    mark = wback_line.size();
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_PART, 0));
    maint_wait($sformatf("clean of group %0d", group), done_edge);
    for (int unsigned i = mark; i < wback_line.size(); i++) lines.push_back(wback_line[i]);
  endtask

  // Let write-backs finish, so a later read cannot be forwarded from the write-back buffer
  task settle();
    int unsigned waited = 0;
    while (!env.mem.idle() && waited < 20000) begin
      idle(1);
      waited++;
    end
    idle(8);
  endtask

  function int first_difference(bit [511:0] a, bit [511:0] b);
    for (int k = 0; k < 64; k++) if (a[k*8+:8] != b[k*8+:8]) return k;
    return -1;
  endfunction

  function bit [3:0] all_groups();
    return 4'((1 << (env.ways / 4)) - 1);
  endfunction
endclass

// Stash writes in flight while their partition's group mask moves to another group
class akg_test_stash_meets_mask extends akg_meet2_test;
  function new(akg_env env);
    super.new(env);
    name = "stash_meets_mask";
  endfunction

  function akg_axi_burst stash_write(bit [39:0] line, int unsigned stash);
    akg_axi_burst b;
    if ($urandom_range(2) == 0) b = line_op(1, line, -1, 0);
    else b = make(1, line + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, -1, 0);
    b.user = {2'(stash), 1'b1, 2'b00};
    return b;
  endfunction

  virtual task body();
    akg_axi_burst writes[$];
    akg_axi_burst b;
    bit [33:0] found[$];
    int group_of[bit [33:0]];
    int unsigned groups;
    int unsigned stash;
    int unsigned old_group;
    int unsigned new_group;
    int unsigned first_set;
    int unsigned early;
    int unsigned late;
    int unsigned moved;
    int unsigned mark;
    longint unsigned mask_start;
    longint unsigned mask_done;
    bit [511:0] want;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    groups = env.ways / 4;
    stash = env.parts - 1;
    for (int round = 0; round < 6; round++) begin
      old_group = round % groups;
      new_group = (round + 1) % groups;
      first_set = $urandom_range(env.sets - 65);
      reg_write(AKG_SLC_GMASK_OFFSET(stash), 32'(1 << old_group));
      writes.delete();
      group_of.delete();
      idle(4);

      // Send the first 40 writes with their fetches held, and move the mask while they wait
      env.mem.hold_reads = 1;
      mark = wback_line.size();
      for (int i = 0; i < 64; i++) writes.push_back(stash_write(env.line_addr(500 + round, first_set + i), stash));
      for (int i = 0; i < 40; i++) begin
        note_write(writes[i]);
        send(writes[i]);
      end
      idle(40 + 12 * round);
      mask_start = env.sys.cb.cycle;
      reg_write(AKG_SLC_GMASK_OFFSET(stash), 32'(1 << new_group));
      mask_done = env.apb.done_cycle;

      // Send the rest after the mask write and release the fetches a little later
      for (int i = 40; i < 64; i++) begin
        note_write(writes[i]);
        send(writes[i]);
      end
      idle(3 * round);
      env.mem.hold_reads = 0;
      env.drain();
      settle();
      for (int unsigned i = mark; i < wback_line.size(); i++)
        akg_report::fail($sformatf("%s: round %0d, line %09h written to memory before the cleans", name, round,
                                   wback_line[i]));

      // Find the group of every line by cleaning one group at a time
      for (int g = 0; g < groups; g++) begin
        clean_group(g, found);
        foreach (found[i]) begin
          expect_true(!group_of.exists(found[i]),
                      $sformatf("%s: round %0d, line %09h written back by the cleans of groups %0d and %0d", name,
                                round, found[i], group_of[found[i]], g));
          group_of[found[i]] = g;
        end
      end
      reg_write(AKG_SLC_GMASK_OFFSET(0), 32'(all_groups()));

      // Each write allocated in a group of the old or the new mask
      early = 0;
      late = 0;
      moved = 0;
      foreach (writes[i]) begin
        b = writes[i];
        if (!group_of.exists(b.addr[39:6])) begin
          akg_report::fail($sformatf("%s: round %0d, stash write %0d to %010h left no dirty line in any group", name,
                                     round, i, b.addr));
          continue;
        end
        if (group_of[b.addr[39:6]] == new_group) moved++;
        expect_true(group_of[b.addr[39:6]] == old_group || group_of[b.addr[39:6]] == new_group,
                    $sformatf("%s: round %0d, stash write %0d to %010h allocated in group %0d, masks were group %0d then %0d",
                              name, round, i, b.addr, group_of[b.addr[39:6]], old_group, new_group));

        // A write answered before the mask write began committed under the old mask
        if (b.done_cycle < mask_start) begin
          early++;
          expect_true(group_of[b.addr[39:6]] == old_group,
                      $sformatf("%s: round %0d, stash write %0d to %010h answered at %0d before the mask write at %0d is in group %0d, expected %0d",
                                name, round, i, b.addr, b.done_cycle, mask_start, group_of[b.addr[39:6]], old_group));
        end

        // A write whose address and data came after the mask write completed sees the new mask
        if (b.addr_cycle > mask_done && b.data_cycle > mask_done) begin
          late++;
          expect_true(group_of[b.addr[39:6]] == new_group,
                      $sformatf("%s: round %0d, stash write %0d to %010h sent at %0d after the mask write completed at %0d is in group %0d, expected %0d",
                                name, round, i, b.addr, b.addr_cycle, mask_done, group_of[b.addr[39:6]], new_group));
        end

        // Memory holds the write after the clean
        want = expected_line(b.addr);
        expect_true(env.mem.peek(b.addr[39:6]) == want,
                    $sformatf("%s: round %0d, line %010h in memory differs from its stash write at byte %0d", name,
                              round, b.addr, first_difference(env.mem.peek(b.addr[39:6]), want)));
      end
      foreach (writes[i]) check_line(writes[i].addr, $sformatf("%s round %0d", name, round), 0);
      expect_true(early > 0 && late > 0 && early + late < 64,
                  $sformatf("%s: round %0d, %0d writes answered before the mask write and %0d sent after it, of 64", name,
                            round, early, late));
      akg_report::info($sformatf("%s: round %0d, group %0d to %0d, %0d writes answered before the mask write, %0d sent after it, %0d in the new group",
                                 name, round, old_group, new_group, early, late, moved));
    end
    reg_write(AKG_SLC_GMASK_OFFSET(stash), 32'(all_groups()));
  endtask
endclass

// Reads and writes of a line whose maintenance clean write-back memory holds
class akg_test_clean_inflight_access extends akg_meet2_test;
  function new(akg_env env);
    super.new(env);
    name = "clean_inflight_access";
  endfunction

  virtual task body();
    akg_axi_burst b;
    akg_axi_burst read;
    akg_axi_burst write;
    bit [39:0] line;
    bit [31:0] hits_before;
    bit [31:0] misses_before;
    bit [31:0] value;
    bit [511:0] cleaned;
    int unsigned mark;
    int unsigned fetches;
    int unsigned waited;
    longint unsigned release_edge;
    longint unsigned done_edge;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    for (int round = 0; round < 8; round++) begin
      line = env.line_addr(600 + round, $urandom_range(env.sets - 1));

      // Make the line dirty and hold its clean write-back
      b = line_op(1, line, -1, 0);
      note_write(b);
      run_one(b);
      settle();
      cleaned = expected_line(line);
      env.mem.hold_writes = 1;
      mark = wback_line.size();
      maint_prepare(line, 1);
      reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0));
      waited = 0;
      while (writes_since(line, mark) == 0 && waited < 2000) begin
        idle(1);
        waited++;
      end
      if (writes_since(line, mark) == 0) begin
        akg_report::fail($sformatf("%s: round %0d, no write-back of %010h 2000 cycles after the clean", name, round, line));
        env.mem.hold_writes = 0;
        return;
      end
      idle(round);

      // A read hits the array and counts as a hit
      reg_read(AKG_SLC_CNT_HIT_OFFSET(0), hits_before);
      reg_read(AKG_SLC_CNT_MISS_OFFSET(0), misses_before);
      fetches = fetches_of(line);
      read = line_op(0, line, -1, 0);
      send(read);
      env.axi.wait_done(read, 3000);
      expect_true(read.done, $sformatf("%s: round %0d, read of %010h did not complete while its write-back was held", name,
                                       round, line));
      expect_true(fetches_of(line) == fetches,
                  $sformatf("%s: round %0d, read of %010h fetched the line during its clean write-back", name, round, line));
      if (read.done) begin
        expect_true(read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY && {read.rdata[1], read.rdata[0]} == cleaned,
                    $sformatf("%s: round %0d, read of %010h during its write-back answered %0d %0d, data %s", name,
                              round, line, read.rresp[0], read.rresp[1],
                              pick({read.rdata[1], read.rdata[0]} == cleaned, "right", "wrong")));
      end
      idle(6);
      reg_expect_value(AKG_SLC_CNT_HIT_OFFSET(0), hits_before + 1, $sformatf("round %0d HIT0 after the read", round));
      reg_expect_value(AKG_SLC_CNT_MISS_OFFSET(0), misses_before, $sformatf("round %0d MISS0 after the read", round));

      // A write waits for the entry to free, then hits
      write = line_op(1, line, -1, 0);
      note_write(write);
      send(write);
      idle(40);
      expect_true(!write.done, $sformatf("%s: round %0d, write of %010h answered at %0d while its clean write-back was held",
                                         name, round, line, write.done_cycle));
      release_edge = env.sys.cb.cycle;
      @(negedge env.mem.vif.clk);
      env.mem.hold_writes = 0;
      env.axi.wait_done(write, 3000);
      maint_wait($sformatf("round %0d", round), done_edge);
      expect_true(write.done && write.bresp == RESP_OKAY,
                  $sformatf("%s: round %0d, write of %010h did not complete with OKAY after the release", name, round, line));
      settle();
      expect_true(env.mem.peek(line[39:6]) == cleaned,
                  $sformatf("%s: round %0d, memory holds a different line than the clean wrote back", name, round));
      reg_expect_value(AKG_SLC_CNT_HIT_OFFSET(0), hits_before + 2, $sformatf("round %0d HIT0 after the write", round));
      reg_expect_value(AKG_SLC_CNT_MISS_OFFSET(0), misses_before, $sformatf("round %0d MISS0 after the write", round));

      // The write left the line dirty with its own data
      fetches = fetches_of(line);
      check_line(line, $sformatf("%s round %0d", name, round), 0);
      expect_true(fetches_of(line) == fetches,
                  $sformatf("%s: round %0d, read of %010h after the write fetched it", name, round, line));
      mark = wback_line.size();
      maint_run(AKG_SLC_MAINT_OP_CLEAN, line, 1, 0, $sformatf("round %0d second clean", round));
      expect_true(writes_since(line, mark) == 1 && env.mem.peek(line[39:6]) == expected_line(line),
                  $sformatf("%s: round %0d, second clean wrote %010h back %0d times, memory %s", name, round, line,
                            writes_since(line, mark), pick(env.mem.peek(line[39:6]) == expected_line(line),
                                                           "right", "wrong")));
      akg_report::info($sformatf("%s: round %0d, write answered %0d edges after memory was let go", name, round,
                                 longint'(write.done_cycle) - longint'(release_edge)));
    end
  endtask

  task reg_expect_value(bit [11:0] addr, bit [31:0] want, string what);
    bit [31:0] value;
    reg_read(addr, value);
    expect_true(value == want, $sformatf("%s: %s: read %08h, expected %08h", name, what, value, want));
  endtask
endclass

// IRQ_STATUS.FLT cleared in the cycles around a line's insert into the failed-line table or its drop
class akg_test_irq_flt_meets_insert extends akg_test_flt_clear_meets_insert;
  function new(akg_env env);
    super.new(env);
    name = "irq_flt_meets_insert";
  endfunction

  // Empty the table, or fill it and clear only the overflow, and clear the cause. Then hold the
  // second write-back of a new failing line.
  task prepare_insert(bit full, output bit [39:0] line);
    reg_write(FLT_CLEAR, full ? 32'h100 : 32'h10F);
    if (full) fill_table();
    reg_write(IRQ_STATUS, AKG_SLC_IRQ_FLT_MASK);
    failing_line(line);
    hold_second('{line});
  endtask

  // Find the edge after the second refusal at which FLT shows in IRQ_STATUS
  task calibrate_irq(bit full, output int update);
    bit [39:0] line;
    bit [31:0] status;
    longint unsigned done;
    int distance;
    int first_seen;
    int last_unseen;
    first_seen = 1000;
    last_unseen = -1000;
    for (int offset = 0; offset <= 12; offset++) begin
      prepare_insert(full, line);
      reg_read(IRQ_STATUS, status);
      expect_true((status & AKG_SLC_IRQ_FLT_MASK) == 0,
                  $sformatf("%s: IRQ_STATUS %08h has FLT before the second refusal of %010h", name, status, line));
      release_round(offset, 0, IRQ_STATUS, 0, status, done);
      distance = int'(longint'(done) - longint'(last_refusal(line)));
      if ((status & AKG_SLC_IRQ_FLT_MASK) != 0) begin
        if (distance < first_seen) first_seen = distance;
      end else if (distance > last_unseen) last_unseen = distance;
    end
    update = first_seen - 2;
    expect_true(first_seen == last_unseen + 1,
                $sformatf("%s: reads first show FLT at distance %0d but miss it up to %0d", name, first_seen,
                          last_unseen));
    akg_report::info($sformatf("%s: FLT set %0d edges after the refusal that %s the line", name, update,
                               pick(full, "drops", "inserts")));
  endtask

  // Clear FLT from three edges before to three edges after the insert or drop
  task sweep(bit full, int update);
    bit [39:0] line;
    bit [31:0] status;
    bit [31:0] unused;
    longint unsigned done;
    longint unsigned insert_edge;
    bit want;
    bit seen[longint];
    string what;
    what = pick(full, "drop", "insert");
    for (int offset = update - 3; offset <= update + 3; offset++) begin
      prepare_insert(full, line);
      fork
        release_round(offset, 1, IRQ_STATUS, AKG_SLC_IRQ_FLT_MASK, unused, done);
        watch_irq(env.sys.cb.cycle, env.sys.cb.cycle + 200);
      join
      insert_edge = last_refusal(line) + update;
      expect_true(irq_high == insert_edge + 2,
                  $sformatf("%s: irq rose at %0d, two edges after the %s at %0d expected", name, irq_high, what,
                            insert_edge));
      seen[longint'(done) - longint'(insert_edge)] = 1;
      want = done <= insert_edge;
      reg_read(IRQ_STATUS, status);
      expect_true(status[2] == want,
                  $sformatf("%s: FLT cleared at edge %0d, %0d edges from the %s of %010h at %0d, reads %0d, expected %0d",
                            name, done, longint'(done) - longint'(insert_edge), what, line, insert_edge, status[2],
                            want));
      reg_read(FLT_STATUS, status);
      expect_true(status[3:0] == (full ? 4'hF : 4'h1) && status[8] == full,
                  $sformatf("%s: FLT_STATUS %08h after the %s of %010h", name, status, what, line));
      akg_report::info($sformatf("%s: FLT cleared %0d edges from the %s, cause %s", name,
                                 longint'(done) - longint'(insert_edge), what, pick(want, "kept", "cleared")));
    end
    expect_true(seen.exists(0) && seen.exists(1) && seen.exists(-1),
                $sformatf("%s: no clear met the %s or the edges beside it", name, what));
  endtask

  virtual task body();
    int update;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    env.mem.fixed_latency = 20;
    reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
    for (int full = 0; full <= 1; full++) begin
      reg_write(IRQ_ENABLE_ADDR, 0);
      calibrate_irq(full, update);
      reg_write(IRQ_ENABLE_ADDR, AKG_SLC_IRQ_FLT_MASK);
      sweep(full, update);
    end
    reg_write(IRQ_ENABLE_ADDR, 0);
    reg_write(FLT_CLEAR, 32'h10F);
    clear_log();
  endtask
endclass

// Corrected errors of the read and the write data buffer logged in the same cycle
class akg_test_buffer_errors_meet extends akg_meet2_test;
  akg_axi_burst reads[$];
  akg_axi_burst miss;
  int read_row;
  int write_row;

  function new(akg_env env);
    super.new(env);
    name = "buffer_errors_meet";
  endfunction

  // Queue sixteen read hits of one ID behind a low RREADY and flip one bit in the last one's row
  task stage_read(bit behind_miss);
    akg_axi_burst b;
    bit [39:0] lines[$];
    bit [63:0] words[$];
    bit [7:0] id;
    int unsigned waited;
    reads.delete();
    id = 8'($urandom);

    // Write the lines with another ID than a staged write miss, which would hold them behind it
    for (int i = 0; i < 16; i++) begin
      lines.push_back(fresh_line(fresh_set()));
      b = line_op(1, lines[i], behind_miss ? int'(miss.id ^ 8'h80) : -1, 0);
      run_one(b);
      note_write(b);
      expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: write of %010h answered %0d", name, lines[i], b.bresp));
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
    line_words(expected_line(lines[$]), words);
    find_row("u_front.u_rdata.u_rdb", words, 0, read_row);
    flip_word("u_front.u_rdata.u_rdb", read_row, $urandom_range(7), 1, $sformatf("read %010h", lines[$]));
  endtask

  // Hold the fetch of a partial write miss and flip one bit of its row in the write data buffer
  task stage_write();
    bit [63:0] words[$];
    int unsigned fetches;
    int unsigned waited;
    miss = line_op(1, fresh_line(fresh_set()), -1, 0);
    miss.wstrb[0][0] = 0;
    env.mem.hold_reads = 1;
    fetches = env.mem.fetches.size();
    send(miss);
    waited = 0;
    while (env.mem.fetches.size() == fetches && waited < 5000) begin
      idle(1);
      waited++;
    end
    if (env.mem.fetches.size() == fetches) akg_report::fail($sformatf("%s: partial write miss sent no fetch", name));
    idle(10);
    half_words(miss.wdata[1], words);
    find_row("u_front.u_write.u_wdb", words, 4, write_row);
    flip_word("u_front.u_write.u_wdb", write_row, 4 + $urandom_range(3), 1, $sformatf("write miss %010h", miss.addr));
  endtask

  task let_reads_go(longint unsigned edge_);
    wait_edge(edge_);
    @(negedge env.mem.vif.clk);
    env.axi.rready_pct = 100;
  endtask

  task let_fetch_go(longint unsigned edge_);
    wait_edge(edge_);
    @(negedge env.mem.vif.clk);
    env.mem.hold_reads = 0;
  endtask

  // Stage the chosen events, release them at the given distances from a base edge, and return
  // the edge at which irq rose, counted from the base
  task run_round(bit with_read, bit with_write, int read_at, int write_at, output int irq_at);
    longint unsigned base;
    clear_log();
    if (with_write) stage_write();
    if (with_read) stage_read(with_write);
    clear_log();
    base = env.sys.cb.cycle + 20;
    fork
      if (with_read) let_reads_go(base + longint'(read_at));
      if (with_write) let_fetch_go(base + longint'(write_at));
      watch_irq(base, base + 400);
    join
    irq_at = irq_high == 0 ? -1 : int'(longint'(irq_high) - longint'(base));
    foreach (reads[i]) env.axi.wait_done(reads[i], 50000);
    if (with_write) begin
      env.axi.wait_done(miss, 50000);
      note_write(miss);
      expect_true(miss.done && miss.bresp == RESP_OKAY, $sformatf("%s: write miss %010h answered %0d", name, miss.addr,
                                                                  miss.bresp));
    end
    reads.delete();
    idle(20);
  endtask

  virtual task body();
    bit [31:0] status;
    bit [31:0] count;
    bit [31:0] addr_lo;
    int read_delay;
    int write_delay;
    int irq_at;
    bit [11:0] want_field;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    env.mem.fixed_latency = 20;
    reg_write(IRQ_ENABLE_ADDR, AKG_SLC_IRQ_ERROR_MASK);

    // Time each event alone by the irq pin
    run_round(1, 0, 0, 0, read_delay);
    run_round(0, 1, 0, 0, write_delay);
    expect_true(read_delay > 0 && write_delay > 0,
                $sformatf("%s: irq rose %0d edges after the reads were let go and %0d after the fetch", name, read_delay,
                          write_delay));
    akg_report::info($sformatf("%s: irq %0d edges after the reads go, %0d after the fetch goes", name, read_delay,
                               write_delay));

    // Bring the two corrections together, the read's from two edges early to two late
    for (int delta = -2; delta <= 2; delta++) begin
      run_round(1, 1, write_delay - read_delay + delta, 0, irq_at);
      expect_true(irq_at == write_delay + (delta < 0 ? delta : 0),
                  $sformatf("%s: read %0d edges from the write: irq rose at %0d, expected %0d", name, delta, irq_at,
                            write_delay + (delta < 0 ? delta : 0)));
      reg_read(ERR_COUNT0 + 12'h1C, count);
      expect_true(count[31:16] == 2 && count[15:0] == 0,
                  $sformatf("%s: read %0d edges from the write: ERR_COUNT7 %08h, expected two BUF_CE", name, delta,
                            count));

      // The read data buffer is the lower source, so it wins the cycle they share
      want_field = delta <= 0 ? buffer_field(read_row, 1) : buffer_field(write_row, 2);
      reg_read(ERR_STATUS, status);
      reg_read(ERR_STATUS + 12'h4, addr_lo);
      expect_true(status[9:8] == 2'b11 && status[3:0] == BUF_CE && addr_lo == 32'(want_field),
                  $sformatf("%s: read %0d edges from the write: ERR_STATUS %08h ERR_ADDR_LO %08h, expected VALID, OVERFLOW, class %0d at %03h",
                            name, delta, status, addr_lo, BUF_CE, want_field));
      akg_report::info($sformatf("%s: read %0d edges from the write: ERR_COUNT7 %08h, ERR_STATUS %08h, ERR_ADDR_LO %08h",
                                 name, delta, count, status, addr_lo));
    end
    env.mem.fixed_latency = 0;
    reg_write(IRQ_ENABLE_ADDR, 0);
    clear_log();
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_meet2_test(string name, akg_env env);
  akg_test_stash_meets_mask stash_meets_mask;
  akg_test_clean_inflight_access clean_inflight_access;
  akg_test_irq_flt_meets_insert irq_flt_meets_insert;
  akg_test_buffer_errors_meet buffer_errors_meet;
  case (name)
    "stash_meets_mask": begin stash_meets_mask = new(env); return stash_meets_mask; end
    "clean_inflight_access": begin clean_inflight_access = new(env); return clean_inflight_access; end
    "irq_flt_meets_insert": begin irq_flt_meets_insert = new(env); return irq_flt_meets_insert; end
    "buffer_errors_meet": begin buffer_errors_meet = new(env); return buffer_errors_meet; end
    default: return null;
  endcase
endfunction
