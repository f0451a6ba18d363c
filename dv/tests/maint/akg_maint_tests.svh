// Maintenance and counter tests

// Every command and scope on an idle slice
class akg_test_maint_idle extends akg_maint_test;
  int unsigned region_sets = 8;

  function new(akg_env env);
    super.new(env);
    name = "maint_idle";
  endfunction

  // Give each set of the region one dirty line per group and one clean line
  task populate(int unsigned first_set, int unsigned tag);
    akg_line_op_t ops[$];
    for (int g = 0; g < env.ways / 4; g++) begin
      ops.delete();
      for (int s = 0; s < region_sets; s++) ops.push_back('{line_of(tag + g, first_set + s), 1'b1, 0, -1});
      run_batch(ops);
    end
    ops.delete();
    for (int s = 0; s < region_sets; s++) ops.push_back('{line_of(tag, first_set + s), 1'b0, 0, -1});
    run_batch(ops);
    ops.delete();
    for (int s = 0; s < region_sets; s++) ops.push_back('{line_of(tag + 8, first_set + s), 1'b0, 0, -1});
    run_batch(ops);
  endtask

  task verify_region(int unsigned first_set, int unsigned tag, string what);
    for (int s = 0; s < region_sets; s++) begin
      for (int g = 0; g < env.ways / 4; g++) verify_line(line_of(tag + g, first_set + s), 0, what);
      verify_line(line_of(tag + 8, first_set + s), 0, what);
    end
  endtask

  virtual task body();
    int unsigned ops[3] = '{AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_OP_CLEAN_INVALIDATE};
    int unsigned first_set;
    int unsigned tag;
    int unsigned part;
    int unsigned way;
    int unsigned kase;
    bit [3:0] all;
    all = 4'((1 << (env.ways / 4)) - 1);
    watch_memory();
    kase = 0;
    foreach (ops[o]) begin
      for (int scope = 0; scope < 4; scope++) begin
        first_set = 16 + kase * 2 * region_sets;
        tag = 16 + kase * 16;
        populate(first_set, tag);
        case (scope)
          // Range by lines over part of the region
          0: run_command(ops[o], AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(tag + 1, first_set + 2), region_sets / 2);
          // Range by sets over one tag everywhere and the next tag in part of the sets
          1: run_command(ops[o], AKG_SLC_MAINT_SCOPE_RANGE, env.parts - 1, env.line_addr(tag + 1, 0),
                         env.sets + first_set + region_sets / 2);
          // One way of one set, a dirty or a clean line or an empty way
          2: begin
            way = kase % 3 == 0 ? 4 : (kase % 3 == 1 ? 1 : 2);
            run_command(ops[o], AKG_SLC_MAINT_SCOPE_SETWAY, 0, 0, 0, first_set + kase % region_sets, way);
          end
          // The groups of one partition's mask, another partition's lines included
          3: begin
            part = env.parts - 1;
            set_mask(part, 4'b0010 | (kase[0] ? 4'b0001 : 4'b0000));
            run_command(ops[o], AKG_SLC_MAINT_SCOPE_PART, part);
            set_mask(part, all);
          end
          default: ;
        endcase
        check_write_backs();
        take_dropped();
        verify_region(first_set, tag, $sformatf("maint_idle op %0d scope %0d", ops[o], scope));
        akg_report::info($sformatf("maint_idle: op %0d scope %0d checked", ops[o], scope));
        kase++;
      end
    end
  endtask
endclass

// Taken and refused commands, trivial commands, the top of the address space, a command during
// initialization
class akg_test_maint_commands extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "maint_commands";
  endfunction

  // Write a command during the initialization walk
  virtual task start_up();
    bit [31:0] status;
    bit [31:0] init;
    bit slverr;
    longint unsigned took;
    env.reset();
    regs.reset();
    cache.reset();
    idle(100);
    start_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0, 40'h00_2000_0000, 4);
    env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
    env.apb.read(AKG_SLC_STATUS_OFFSET, init, slverr);
    expect_true(status == AKG_SLC_MAINT_STATUS_BUSY_MASK && init == 0,
                $sformatf("maint_commands: MAINT_STATUS %08h right after a command written during initialization (STATUS %08h), expected BUSY",
                          status, init));
    wait_command(env.init_walk * 2 + 2000, took);
    expect_true(cmd_completed && cmd_done >= env.release_cycle + env.init_walk,
                $sformatf("maint_commands: command written during initialization done %0d cycles after release, inside the %0d-cycle walk",
                          cmd_completed ? cmd_done - env.release_cycle : 0, env.init_walk));
    env.wait_ready();
    regs.set(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK);
    reg_check(AKG_SLC_MAINT_CMD_OFFSET, "command taken during initialization");
  endtask

  virtual task body();
    bit [31:0] status;
    bit slverr;
    longint unsigned took;
    bit [39:0] top;
    akg_line_op_t ops[$];
    watch_memory();

    // Refused commands change nothing and answer PSLVERR
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, 3, 0), "reserved scope");
    if (env.parts < 4)
      reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, env.parts),
                "partition out of range");
    if (env.parts < 4)
      reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_NONE, AKG_SLC_MAINT_SCOPE_PART, 3),
                "partition out of range");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 32'(env.sets), "set out of range");
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_SCOPE_SETWAY, 0),
              "set out of range");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 32'(env.ways) << 16, "way out of range");
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_SCOPE_SETWAY, 0),
              "way out of range");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 32'hFFFF_FFFF, "setway all ones");
    reg_check(AKG_SLC_MAINT_SETWAY_OFFSET, "setway keeps 24 bits");
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_SETWAY, 0),
              "set and way out of range");
    reg_check(AKG_SLC_MAINT_CMD_OFFSET, "after refused commands");
    reg_expect(AKG_SLC_MAINT_STATUS_OFFSET, 0, "after refused commands");
    akg_report::info("maint_commands: refused commands checked");

    // A write without PSTRB lane 0 starts nothing
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_PART, 0),
              "no lane 0", 4'b1110);
    idle(4);
    reg_expect(AKG_SLC_MAINT_STATUS_OFFSET, 0, "write without lane 0");
    reg_check(AKG_SLC_MAINT_CMD_OFFSET, "write without lane 0");

    // OP 0 and a range of no lines complete within eight cycles
    for (int i = 0; i < 5; i++) begin
      start_command(i < 3 ? AKG_SLC_MAINT_OP_NONE : (i == 3 ? AKG_SLC_MAINT_OP_CLEAN_INVALIDATE : AKG_SLC_MAINT_OP_CLEAN),
                    i < 3 ? i : AKG_SLC_MAINT_SCOPE_RANGE, 0, 40'h00_2100_0000, 0);
      idle(8);
      env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
      expect_true(status == AKG_SLC_MAINT_STATUS_DONE_MASK,
                  $sformatf("maint_commands: MAINT_STATUS %08h eight cycles after empty command %0d", status, i));
      wait_command(100, took);
    end

    // A busy engine refuses a second command and keeps the first
    ops.delete();
    for (int s = 0; s < 16; s++) ops.push_back('{line_of(3, s * 37), 1'b1, 0, -1});
    run_batch(ops);
    start_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(3, 0), 2 * env.sets);
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_SCOPE_PART, 0),
              "while busy");
    reg_check(AKG_SLC_MAINT_CMD_OFFSET, "refused while busy");
    env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
    expect_true(status == AKG_SLC_MAINT_STATUS_BUSY_MASK,
                $sformatf("maint_commands: MAINT_STATUS %08h while a set walk runs", status));
    wait_command(20 * env.sets + 20000, took);
    check_write_backs();
    expect_true(!cmd_completed || took >= 5 * env.sets, $sformatf("maint_commands: set walk done in %0d cycles, under five per set", took));

    // Lines past the top of the address space are ignored, not wrapped to zero
    top = 40'hFF_FFFF_FF80;
    ops.delete();
    ops.push_back('{top[39:6], 1'b1, 0, -1});
    ops.push_back('{34'(top[39:6] + 1), 1'b1, 0, -1});
    ops.push_back('{34'd0, 1'b1, 0, -1});
    ops.push_back('{34'd1, 1'b1, 0, -1});
    run_batch(ops);
    run_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0, top, 6);
    check_write_backs();
    run_command(AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, AKG_SLC_MAINT_SCOPE_RANGE, 0, top, 32'hFFFF_FFFF);
    check_write_backs();
    take_dropped();
    verify_line(top[39:6], 0, "maint_commands top line");
    verify_line(34'd0, 0, "maint_commands line zero");
    verify_line(34'd1, 0, "maint_commands line one");

    // MAINT_DONE raises irq only while enabled
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK, "enable");
    check_irq("enabled, nothing pending");
    start_command(AKG_SLC_MAINT_OP_NONE, AKG_SLC_MAINT_SCOPE_RANGE, 0);
    idle(12);
    check_irq("MAINT_DONE enabled");
    expect_true(env.apb_monitor.vif.irq === 1'b1, "maint_commands: irq low with MAINT_DONE pending and enabled");
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 0, "disable");
    check_irq("MAINT_DONE disabled");
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_ALL_MASK, "enable");
    check_irq("MAINT_DONE enabled again");
    wait_command(100, took);
    check_irq("MAINT_DONE cleared");
    expect_true(env.apb_monitor.vif.irq === 1'b0, "maint_commands: irq high after MAINT_DONE was cleared");
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 0, "disable");
    akg_report::info("maint_commands: done");
  endtask
endclass

// Every command and scope while another partition's traffic runs in the same sets
class akg_test_maint_traffic extends akg_maint_test;
  int unsigned sets_used = 6;
  int unsigned busy_part;

  function new(akg_env env);
    super.new(env);
    name = "maint_traffic";
  endfunction

  // Random bursts of the other partition on its own tags in the same sets, without stash hints
  task traffic(int unsigned count, int unsigned first_set);
    akg_axi_burst b;
    int unsigned set;
    for (int i = 0; i < count; i++) begin
      set = first_set + $urandom_range(sets_used - 1);
      b = random_burst($urandom_range(1), env.line_addr(200 + $urandom_range(env.ways * 2), set), 1, 4);
      if (b.write) begin
        b.user = 5'(busy_part);
        b.wdata.delete();
        akg_fill_write(b, $urandom_range(1) ? 100 : 70);
      end else b.user = 5'(busy_part);
      send(b);
      if ($urandom_range(3) == 0) idle($urandom_range(20));
      while (env.axi.pending() > 60) idle(1);
    end
  endtask

  virtual task body();
    int unsigned ops[3] = '{AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_OP_CLEAN_INVALIDATE};
    int unsigned sets[$];
    int unsigned first_set;
    int unsigned tag;
    int unsigned kase;
    longint unsigned took;
    bit [3:0] all;
    all = 4'((1 << (env.ways / 4)) - 1);
    busy_part = 1;
    watch_memory();
    env.mem.b_gap_pct = 20;

    // Partition 0 owns group 0, the busy partition the others
    set_mask(busy_part, all & ~4'b0001);
    kase = 0;
    foreach (ops[o]) begin
      for (int scope = 0; scope < 3; scope++) begin
        first_set = 40 + kase * 8;
        tag = 16 + kase * 8;
        sets.delete();
        for (int s = 0; s < sets_used; s++) sets.push_back(first_set + s);
        set_mask(0, 4'b0001);
        fill_dirty(sets, tag, 0, 4'b0001);

        // Start the other partition's traffic, then the command
        stream_done = 0;
        fork
          begin
            traffic(150, first_set);
            stream_done = 1;
          end
        join_none
        idle(200);
        case (scope)
          0: start_command(ops[o], AKG_SLC_MAINT_SCOPE_RANGE, busy_part, env.line_addr(tag + 1, first_set + 1),
                           sets_used - 2);
          1: start_command(ops[o], AKG_SLC_MAINT_SCOPE_SETWAY, 0, 0, 0, first_set + 2, kase % 4);
          default: start_command(ops[o], AKG_SLC_MAINT_SCOPE_PART, 0);
        endcase
        wait_command(20 * env.sets + 50000, took);
        wait (stream_done);
        env.drain();
        settle();
        take_dropped();
        foreach (sets[s]) for (int k = 0; k < 4; k++) verify_line(line_of(tag + k, sets[s]), 0, "maint_traffic");
        akg_report::info($sformatf("maint_traffic: op %0d scope %0d checked", ops[o], scope));
        kase++;
      end
    end

    // A range walked by sets under traffic
    first_set = 40 + kase * 8;
    tag = 16 + kase * 8;
    sets.delete();
    for (int s = 0; s < sets_used; s++) sets.push_back(first_set + s);
    fill_dirty(sets, tag, 0, 4'b0001);
    stream_done = 0;
    fork
      begin
        traffic(200, first_set);
        stream_done = 1;
      end
    join_none
    idle(100);
    start_command(AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(tag + 1, 0),
                  2 * env.sets);
    wait_command(20 * env.sets + 50000, took);
    wait (stream_done);
    env.drain();
    settle();
    take_dropped();
    foreach (sets[s]) for (int k = 0; k < 4; k++) verify_line(line_of(tag + k, sets[s]), 0, "maint_traffic set walk");
    set_mask(0, all);
    set_mask(busy_part, all);
    akg_report::info("maint_traffic: done");
  endtask
endclass

// Counters against the model on operations that complete one at a time
class akg_test_counters extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "counters";
  endfunction

  // Random line operations on a few sets, at most one per set at a time
  task random_batches(int unsigned count, int unsigned first_set, int unsigned tags, bit stash);
    akg_line_op_t ops[$];
    int unsigned part;
    int alloc_part;
    bit write;
    for (int i = 0; i < count; i++) begin
      ops.delete();
      for (int s = 0; s < 4; s++) begin
        part = $urandom_range(env.parts - 1);
        write = $urandom_range(2) == 0;
        alloc_part = -1;
        if (stash && write && $urandom_range(2) == 0) alloc_part = $urandom_range(env.parts - 1);
        ops.push_back('{line_of(100 + $urandom_range(tags - 1), first_set + s * 5), write, part, alloc_part});
      end
      run_batch(ops);
    end
  endtask

  virtual task body();
    akg_line_op_t ops[$];
    akg_axi_burst b;
    bit [3:0] all;
    int unsigned set;
    all = 4'((1 << (env.ways / 4)) - 1);
    watch_memory();
    check_counters("after reset");

    // Fill a set's ways, re-read them, then evict clean and dirty lines
    set = 300;
    for (int t = 0; t < env.ways; t++) run_single(line_of(10 + t, set), t % 2, 0);
    check_counters("first fill of a set");
    for (int t = 0; t < env.ways; t++) run_single(line_of(10 + t, set), 0, 0);
    check_counters("re-reads");
    for (int t = 0; t < 2 * env.ways; t++) run_single(line_of(40 + t, set), t % 3 == 0, 0);
    check_counters("evictions");
    akg_report::info("counters: one set checked");

    // Several partitions with masks, and stash writes
    if (env.parts > 2) begin
      set_mask(0, 4'b0011);
      set_mask(1, 4'b0100);
      set_mask(2, 4'b1000);
      set_mask(3, 4'b0000);
    end else begin
      set_mask(0, 4'b0001);
      set_mask(1, 4'b0010);
    end
    random_batches(60, 400, 3 * env.ways, 0);
    check_counters("partitions with masks");
    random_batches(60, 500, 2 * env.ways, 1);
    check_counters("stash writes");
    set_mask(env.parts - 1, 0);
    random_batches(30, 600, env.ways, 1);
    check_counters("an empty mask");
    for (int p = 0; p < env.parts; p++) set_mask(p, all);
    akg_report::info("counters: partitions checked");

    // A burst over two lines counts twice
    b = make(0, env.line_addr(7, 700) + 40'd32, 2, 5, BURST_INCR, -1, 0);
    void'(cache.access(line_of(7, 700), 0, 0));
    void'(cache.access(line_of(7, 701), 0, 0));
    run_one(b);
    settle();
    check_counters("a two-line burst");

    // A clean counts its write-backs to the command's partition
    run_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, env.parts - 1, env.line_addr(100, 0), 2 * env.sets);
    check_counters("after a clean");

    // A write clears a counter whatever its data and strobes
    for (int p = 0; p < env.parts; p++) begin
      reg_write(AKG_SLC_CNT_HIT_OFFSET(p), 32'hFFFF_FFFF, "clear", 4'b0000);
      reg_write(AKG_SLC_CNT_MISS_OFFSET(p), 32'h1234_5678, "clear", 4'b0101);
      reg_write(AKG_SLC_CNT_EVICT_OFFSET(p), 32'h0, "clear");
      reg_write(AKG_SLC_CNT_WBACK_OFFSET(p), 32'hFFFF_FFFF, "clear");
    end
    cache.clear_counts();
    check_counters("after clearing");
    random_batches(20, 400, 3 * env.ways, 1);
    check_counters("counting again after clearing");
    akg_report::info("counters: done");
  endtask
endclass

// An address-range invalidate that meets queued writes to its lines
class akg_test_maint_inval_writes extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "maint_inval_writes";
  endfunction

  virtual task body();
    akg_axi_burst writes[$];
    akg_axi_burst b;
    akg_line_op_t ops[$];
    bit [33:0] first;
    bit [511:0] got;
    akg_line_set images;
    int unsigned applied;
    int unsigned dropped;
    longint unsigned took;
    int unsigned lines = 16;
    watch_memory();
    for (int round = 0; round < 8; round++) begin
      first = line_of(20 + round, 64);

      // Dirty lines that memory does not have yet
      ops.delete();
      for (int i = 0; i < lines; i++) ops.push_back('{34'(first + i), 1'b1, 0, -1});
      run_batch(ops);

      // Queue writes inside every line, then invalidate the range among them
      prepare_command(AKG_SLC_MAINT_OP_INVALIDATE, AKG_SLC_MAINT_SCOPE_RANGE, 0, {first, 6'd0}, lines);
      writes.delete();
      for (int i = 0; i < lines; i++) begin
        if ($urandom_range(1)) b = make(1, {34'(first + i), 6'd0} + 40'($urandom_range(1) * 32), 0, 5, BURST_INCR, i % 4, 0);
        else b = make(1, {34'(first + i), 6'd0} + 40'($urandom_range(14) * 4), $urandom_range(1), 2, BURST_INCR, i % 4, 0);
        writes.push_back(b);
        send(b);
      end
      idle($urandom_range(3 * round));
      issue_command();
      wait_command(50000, took);
      env.drain();
      settle();

      // Each line ends with memory's copy, with or without its write on top
      applied = 0;
      dropped = 0;
      for (int i = 0; i < lines; i++) begin
        bit [33:0] l;
        bit [511:0] plus;
        l = 34'(first + i);
        plus = write_applied(env.mem.peek(l), writes[i], l);
        images = new();
        images.images.push_back('{env.mem.peek(l), 64'd0});
        images.images.push_back('{plus, 64'd0});
        env.scoreboard.image[l] = images;
        b = line_op(0, {l, 6'd0}, -1, 0);
        run_one(b);
        got = {b.rdata[1], b.rdata[0]};
        if (got == plus) applied++;
        else if (got == env.mem.peek(l)) dropped++;
        else begin
          bit [511:0] dirty;
          bit [511:0] dirty_plus;
          dirty = expected_line(l);
          dirty_plus = write_applied(dirty, writes[i], l);
          akg_report::fail($sformatf("maint_inval_writes: round %0d, line %09h holds neither memory's copy nor it with the write (%s)",
                                     round, l, got == dirty ? "it holds its dirty data from before the invalidate" :
                                     (got == dirty_plus ? "it holds its dirty data with the write" : "it holds other data")));
          for (int k = 0; k < 64; k++)
            akg_report::debug($sformatf("  byte %0d got %02h memory %02h with write %02h dirty %02h", k, got[k*8+:8],
                                        env.mem.peek(l) >> (k * 8) & 8'hFF, plus[k*8+:8], dirty[k*8+:8]));
        end
        images = new();
        images.images.push_back('{got, 64'd0});
        env.scoreboard.image[l] = images;
        for (int k = 0; k < 64; k++) shadow[{l, 6'(k)}] = got[k*8+:8];
      end
      cache.reset();
      akg_report::info($sformatf("maint_inval_writes: round %0d, %0d lines kept their write, %0d took memory's copy",
                                 round, applied, dropped));
    end
  endtask
endclass

// A group mask written while misses are in flight
class akg_test_mask_inflight extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "mask_inflight";
  endfunction

  virtual task body();
    akg_axi_burst b;
    akg_axi_burst early[$];
    bit [39:0] line;
    bit [3:0] all;
    int unsigned part;
    longint unsigned written;
    all = 4'((1 << (env.ways / 4)) - 1);
    part = env.parts - 1;
    watch_memory();
    for (int round = 0; round < 4; round++) begin
      // Misses of the partition wait on held fetches while its mask is cleared
      env.mem.hold_reads = 1;
      early.delete();
      for (int i = 0; i < 24; i++) begin
        b = line_op($urandom_range(3) == 0, 40'h00_3000_0000 + 40'(round * 'h10000 + i * 64), -1, part);
        if (b.write) note_write(b);
        early.push_back(b);
        send(b);
      end
      idle(20 + round * 7);
      reg_write(AKG_SLC_GMASK_OFFSET(part), 0, "clear the mask");
      written = env.apb.done_cycle;
      env.mem.hold_reads = 0;
      env.drain();

      // Misses after the write allocate nothing, so each read fetches again
      for (int i = 0; i < 8; i++) begin
        line = 40'h00_3800_0000 + 40'(round * 'h10000 + i * 64);
        run_one(line_op(0, line, -1, part));
        run_one(line_op(0, line, -1, part));
        expect_true(fetches_of(line) == 2,
                    $sformatf("mask_inflight: round %0d, two reads of %010h after the mask write fetched %0d times",
                              round, line, fetches_of(line)));
      end

      // Lines of the misses in flight read back their data whichever mask they saw
      foreach (early[i]) check_line(early[i].addr, "mask_inflight in flight", part);
      reg_write(AKG_SLC_GMASK_OFFSET(part), 32'(all), "restore the mask");
      line = 40'h00_3900_0000 + 40'(round * 'h10000);
      run_one(line_op(0, line, -1, part));
      run_one(line_op(0, line, -1, part));
      expect_true(fetches_of(line) == 1,
                  $sformatf("mask_inflight: round %0d, %010h fetched %0d times after the mask was restored", round,
                            line, fetches_of(line)));
      akg_report::info($sformatf("mask_inflight: round %0d done, mask written %0d cycles after the first miss", round,
                                 written - early[0].addr_cycle));
    end
  endtask
endclass

// Review finding 9: commands that must finish under pressure on write-back entries and MSHRs
class akg_test_maint_bound extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "maint_bound";
  endfunction

  virtual task body();
    int unsigned sets[$];
    int unsigned dirty;
    int unsigned other;
    longint unsigned took;
    longint unsigned bound;
    bit [3:0] all;
    bit [3:0] mine;
    akg_axi_burst b;
    all = 4'((1 << (env.ways / 4)) - 1);
    other = 1;
    mine = env.ways == 16 ? 4'b0011 : 4'b0001;
    watch_memory();

    // Every way of partition 0's groups dirty in 32 sets
    for (int s = 0; s < 32; s++) sets.push_back(s * 17 % env.sets);
    set_mask(other, all & ~mine);
    fill_dirty(sets, 20, 0, mine);
    dirty = 32 * 4 * (env.ways == 16 ? 2 : 1);

    // Clean partition 0 while the other partition writes whole lines that evict dirty lines
    stream_done = 0;
    fork
      begin
        for (int i = 0; i < 600; i++) begin
          b = line_op(1, env.line_addr(300 + $urandom_range(40), sets[$urandom_range(31)]), -1, other);
          send(b);
          while (env.axi.pending() > 48) idle(1);
        end
        stream_done = 1;
      end
    join_none
    idle(300);
    start_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_PART, 0);
    bound = 8 * longint'(env.sets) + longint'(dirty) * (env.mem.max_latency + 40);
    wait_command(bound, took);
    wait (stream_done);
    env.drain();
    settle();
    akg_report::info($sformatf("maint_bound: partition clean of %0d dirty lines took %0d cycles, bound %0d", dirty, took,
                               bound));

    // Clean a range by sets while read misses stream into one of its sets
    set_mask(0, 4'b0001);
    sets.delete();
    sets.push_back(5);
    fill_dirty(sets, 60, 0, 4'b0001);
    stream_done = 0;
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          send(line_op(0, env.line_addr(60 + $urandom_range(7), 5), -1, 0));
          while (env.axi.pending() > 24) idle(1);
        end
        stream_done = 1;
      end
    join_none
    idle(200);
    start_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(60, 0), 4 * env.sets);
    bound = 8 * longint'(env.sets) + 4 * (env.mem.max_latency + 40) + 2000;
    wait_command(bound, took);
    akg_report::info($sformatf("maint_bound: range clean by sets under a miss stream took %0d cycles, bound %0d", took,
                               bound));
    wait (stream_done);
    env.drain();

    // The same by lines
    stream_done = 0;
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          send(line_op(0, env.line_addr(60 + $urandom_range(7), 5), -1, 0));
          while (env.axi.pending() > 24) idle(1);
        end
        stream_done = 1;
      end
    join_none
    idle(200);
    start_command(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(60, 5), 1);
    bound = 2000;
    wait_command(bound, took);
    akg_report::info($sformatf("maint_bound: range clean by lines under a miss stream took %0d cycles, bound %0d", took,
                               bound));
    wait (stream_done);
    env.drain();
    set_mask(0, all);
    set_mask(other, all);
    akg_report::info("maint_bound: done");
  endtask
endclass

// Reset in mid-maintenance and in mid-traffic, and the registers after it
class akg_test_reset_maint extends akg_maint_test;
  bit issue_first;

  function new(akg_env env);
    super.new(env);
    name = "reset_maint";
  endfunction

  // Every register reads its reset value
  task check_reset_values(string what);
    foreach (regs.regs[i]) reg_check(regs.regs[i].offset, what);
  endtask

  virtual task body();
    akg_axi_burst read;
    akg_axi_burst write;
    akg_line_op_t ops[$];
    bit [31:0] data;
    bit slverr;
    longint unsigned took;
    watch_memory();
    for (int round = 0; round < 3; round++) begin
      // Dirty lines, counts, an enabled interrupt and a long command in progress
      ops.delete();
      for (int s = 0; s < 24; s++) ops.push_back('{line_of(5 + round, s * 41 % env.sets), 1'b1, 0, -1});
      run_batch(ops);
      reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_ALL_MASK, "enable");
      reg_write(AKG_SLC_GMASK_OFFSET(0), 32'h1, "narrow");
      start_command(round == 1 ? AKG_SLC_MAINT_OP_INVALIDATE : AKG_SLC_MAINT_OP_CLEAN,
                    round == 2 ? AKG_SLC_MAINT_SCOPE_PART : AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(5 + round, 0),
                    env.sets);
      for (int i = 0; i < 60; i++) send(random_burst($urandom_range(1), env.line_addr(50, 3 + i % 7), 2, 4));
      idle($urandom_range(300, 40));
      akg_report::info($sformatf("reset_maint: round %0d, reset with %0d requests open and the command busy", round,
                                 env.scoreboard.outstanding()));

      // Present a read, a write and an APB transfer in the first cycle after reset: a MAINT_STATUS
      // read, an IRQ_ENABLE write, or a command that must wait for the walk
      env.reset($urandom_range(12, 2));
      regs.reset();
      cache.reset();
      read = line_op(0, env.line_addr(5 + round, 0), -1, 0);
      write = line_op(1, env.line_addr(90 + round, 1), -1, 0);
      note_write(write);
      send(read);
      send(write);
      case (round)
        0: begin
          apb_first_access(0, AKG_SLC_MAINT_STATUS_OFFSET, 0, data, slverr);
          expect_true(!slverr && data == 0,
                      $sformatf("reset_maint: MAINT_STATUS read %08h%s in the first cycle after reset", data,
                                pick(slverr, " with PSLVERR", "")));
        end
        1: begin
          apb_first_access(1, AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK, data, slverr);
          expect_true(!slverr, "reset_maint: IRQ_ENABLE write in the first cycle after reset answered PSLVERR");
          regs.set(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK);
        end
        default: begin
          cmd_op = AKG_SLC_MAINT_OP_CLEAN;
          cmd_scope = AKG_SLC_MAINT_SCOPE_RANGE;
          cmd_part = 0;
          issue_first = 1;
          apb_first_access(1, AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(cmd_op, cmd_scope, cmd_part), data, slverr);
          expect_true(!slverr, "reset_maint: MAINT_CMD write in the first cycle after reset answered PSLVERR");
          cmd_start = env.release_cycle;
          regs.set(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(cmd_op, cmd_scope, cmd_part));
          regs.set(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_BUSY_MASK);
          regs.maint_busy = 1;
        end
      endcase
      expect_true(env.apb_monitor.vif.irq === 1'b0, "reset_maint: irq high right after reset");
      check_reset_values("during the walk after reset");
      env.axi.wait_done(read, env.init_walk + 20000);
      env.axi.wait_done(write, 20000);
      check_after_reset(read, "reset_maint");
      check_after_reset(write, "reset_maint");
      env.wait_ready();
      settle();
      regs.set(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK);
      void'(cache.access(read.addr[39:6], 0, 0));
      void'(cache.access(write.addr[39:6], 1, 0));
      check_counters("counters after reset");
      check_irq("after reset");

      // The command written in the first cycle covers no line, since MAINT_LINES is zero after reset, and
      // ends after the walk
      if (issue_first) begin
        expect_clean.delete();
        expect_drop.delete();
        wback_mark = wback_line.size();
        regs.set(AKG_SLC_MAINT_STATUS_OFFSET, 0);
        wait_command(env.init_walk + 20000, took);
        expect_true(cmd_completed && cmd_done >= env.release_cycle + env.init_walk,
                    "reset_maint: command written in the first cycle after reset ended inside the walk");
        issue_first = 0;
      end

      // The engine takes a new command
      run_command(AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, AKG_SLC_MAINT_SCOPE_RANGE, 0, write.addr, 1);
      check_write_backs();
      take_dropped();
      verify_line(write.addr[39:6], 0, "reset_maint");
      reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 0, "disable");
    end
  endtask
endclass

// Review findings 19 and 24: a command that meets a way reserved for a fill in flight
class akg_test_maint_reserved extends akg_maint_test;
  function new(akg_env env);
    super.new(env);
    name = "maint_reserved";
  endfunction

  virtual task body();
    akg_axi_burst b;
    bit [33:0] line;
    bit [511:0] newer;
    bit [31:0] status;
    bit slverr;
    bit write_miss;
    int unsigned scope;
    int unsigned op;
    int unsigned set;
    int unsigned earlier;
    int way;
    longint unsigned took;
    watch_memory();
    for (int round = 0; round < 8; round++) begin
      scope = round % 4;
      write_miss = round >= 4;
      op = write_miss ? AKG_SLC_MAINT_OP_CLEAN :
           (round % 2 ? AKG_SLC_MAINT_OP_INVALIDATE : AKG_SLC_MAINT_OP_CLEAN_INVALIDATE);
      set = 900 % env.sets + round;
      line = line_of(30 + round, set);

      // Reserve a way for the line with a miss whose fetch memory holds
      env.mem.hold_reads = 1;
      if (write_miss) begin
        b = make(1, {line, 6'd0} + 40'd8, 0, 3, BURST_INCR, -1, 0);
        note_write(b);
      end else b = line_op(0, {line, 6'd0}, -1, 0);
      void'(cache.access(line, write_miss, 0));
      way = cache.find(line);
      earlier = fetches_of({line, 6'd0});
      send(b);
      for (int i = 0; i < 2000 && fetches_of({line, 6'd0}) == earlier; i++) idle(1);
      expect_true(fetches_of({line, 6'd0}) != earlier, $sformatf("maint_reserved: no fetch of line %09h", line));
      idle(4);

      // Another agent writes memory behind the fetch, which a dropped line must read afterwards
      if (!write_miss) begin
        for (int w = 0; w < 16; w++) newer[w*32+:32] = $urandom;
        env.mem.poke(line, newer);
      end

      // The command must wait for the fill, then act on the filled line
      case (scope)
        0: start_command(op, AKG_SLC_MAINT_SCOPE_RANGE, 0, {line, 6'd0}, 1);
        1: start_command(op, AKG_SLC_MAINT_SCOPE_RANGE, 0, env.line_addr(30 + round, 0), 2 * env.sets);
        2: start_command(op, AKG_SLC_MAINT_SCOPE_SETWAY, 0, 0, 0, set, way);
        default: start_command(op, AKG_SLC_MAINT_SCOPE_PART, 0);
      endcase
      idle(400);
      env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
      expect_true(status == AKG_SLC_MAINT_STATUS_BUSY_MASK,
                  $sformatf("maint_reserved: round %0d, MAINT_STATUS %08h while the fill of a covered line is held",
                            round, status));
      env.mem.hold_reads = 0;
      wait_command(20 * env.sets + 20000, took);
      env.drain();
      settle();
      take_dropped();
      verify_line(line, 0, $sformatf("maint_reserved round %0d", round));
      akg_report::info($sformatf("maint_reserved: round %0d, op %0d scope %0d on way %0d done", round, op, scope, way));
    end
  endtask
endclass

// Return the maintenance or counter test of the given name, or null
function automatic akg_test akg_create_maint_test(string name, akg_env env);
  akg_test_maint_idle maint_idle;
  akg_test_maint_commands maint_commands;
  akg_test_maint_traffic maint_traffic;
  akg_test_counters counters;
  akg_test_maint_inval_writes maint_inval_writes;
  akg_test_mask_inflight mask_inflight;
  akg_test_maint_bound maint_bound;
  akg_test_reset_maint reset_maint;
  akg_test_maint_reserved maint_reserved;
  case (name)
    "maint_idle": begin maint_idle = new(env); return maint_idle; end
    "maint_commands": begin maint_commands = new(env); return maint_commands; end
    "maint_traffic": begin maint_traffic = new(env); return maint_traffic; end
    "counters": begin counters = new(env); return counters; end
    "maint_inval_writes": begin maint_inval_writes = new(env); return maint_inval_writes; end
    "mask_inflight": begin mask_inflight = new(env); return mask_inflight; end
    "maint_bound": begin maint_bound = new(env); return maint_bound; end
    "reset_maint": begin reset_maint = new(env); return reset_maint; end
    "maint_reserved": begin maint_reserved = new(env); return maint_reserved; end
    default: return null;
  endcase
endfunction
