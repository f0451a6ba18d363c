// Maintenance commands that meet requests

// Commands and their registers
class akg_maint_meet_test extends akg_meet_test;
  longint unsigned start_edge;

  function new(akg_env env);
    super.new(env);
  endfunction

  task maint_prepare(bit [39:0] base, int unsigned lines);
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, base[31:0]);
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(base[39:32]));
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, lines);
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
  endtask

  // Poll MAINT_STATUS until DONE and return the edge of the read that saw it
  task maint_wait(string what, output longint unsigned done_edge);
    bit [31:0] status;
    longint unsigned start;
    start = env.sys.cb.cycle;
    done_edge = 0;
    do begin
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
      if (env.sys.cb.cycle - start > 100000) begin
        akg_report::fail($sformatf("%s: %s: MAINT_STATUS %08h 100000 cycles after the command", name, what, status));
        return;
      end
    end while (!status[1]);
    done_edge = env.apb.done_cycle;
    expect_true(!status[0], $sformatf("%s: %s: MAINT_STATUS %08h has BUSY with DONE", name, what, status));
  endtask

  task maint_run(int unsigned op, bit [39:0] base, int unsigned lines, int unsigned part, string what);
    longint unsigned done_edge;
    maint_prepare(base, lines);
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(op, AKG_SLC_MAINT_SCOPE_RANGE, part));
    maint_wait(what, done_edge);
  endtask

  function int unsigned writes_since(bit [39:0] line, int unsigned mark);
    int unsigned count = 0;
    for (int unsigned i = mark; i < wback_line.size(); i++) if (wback_line[i] == line[39:6]) count++;
    return count;
  endfunction
endclass

// Clean and clean-and-invalidate of a range while writes to its lines arrive
class akg_test_clean_meets_writes extends akg_maint_meet_test;
  function new(akg_env env);
    super.new(env);
    name = "clean_meets_writes";
  endfunction

  function akg_axi_burst racing_write(bit [39:0] line);
    akg_axi_burst b;
    case ($urandom_range(2))
      0: b = line_op(1, line, -1, 0);
      1: b = make(1, line + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, -1, 0);
      default: b = make(1, line + 40'(32 * $urandom_range(1)), 0, 5, BURST_INCR, -1, 0);
    endcase
    return b;
  endfunction

  virtual task body();
    int unsigned count;
    int unsigned ops[2];
    bit [39:0] base;
    bit [39:0] lines[$];
    bit [511:0] previous[$];
    int unsigned offsets[$];
    bit racing[$];
    int unsigned mark;
    int unsigned fetched[$];
    int unsigned span;
    longint unsigned done_edge;
    akg_axi_burst b;
    bit [511:0] got;
    int unsigned with_write;
    int unsigned without_write;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    with_write = 0;
    without_write = 0;
    count = 24;
    ops = '{AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_OP_CLEAN_INVALIDATE};
    base = env.line_addr($urandom_range(100, 4000) * 7, $urandom_range(env.sets - count - 1));
    for (int i = 0; i < count; i++) lines.push_back(base + 40'(64 * i));

    for (int round = 0; round < 12; round++) begin
      int unsigned op;
      op = ops[round % 2];
      span = 4 * count * (1 + round / 4);

      // Dirty every line of the range
      foreach (lines[i]) begin
        b = line_op(1, lines[i], -1, 0);
        note_write(b);
        send(b);
      end
      env.drain();

      // Plan one write to two lines in three, spread over the command's walk
      previous.delete();
      offsets.delete();
      racing.delete();
      foreach (lines[i]) begin
        previous.push_back(expected_line(lines[i]));
        racing.push_back($urandom_range(2) != 0);
        offsets.push_back($urandom_range(span));
      end
      maint_prepare(base, count);
      mark = wback_line.size();
      start_edge = env.sys.cb.cycle;
      fork
        reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(op, AKG_SLC_MAINT_SCOPE_RANGE, 0));
        for (int unsigned t = 0; t <= span; t++) begin
          foreach (lines[i]) begin
            if (racing[i] && offsets[i] == t) begin
              b = racing_write(lines[i]);
              note_write(b);
              send(b);
            end
          end
          @(env.sys.cb);
        end
      join
      maint_wait($sformatf("round %0d", round), done_edge);

      // Memory holds every line as it was at its step, with or without the write
      foreach (lines[i]) begin
        got = env.mem.peek(lines[i][39:6]);
        if (racing[i] && got != previous[i]) with_write++;
        else if (racing[i]) without_write++;
        if (racing[i])
          expect_true(got == previous[i] || got == expected_line(lines[i]),
                      $sformatf("%s: round %0d op %0d: line %010h in memory at DONE holds neither its data before the racing write nor after it",
                                name, round, op, lines[i]));
        else
          expect_true(got == expected_line(lines[i]),
                      $sformatf("%s: round %0d op %0d: line %010h in memory at DONE differs from its last write", name,
                                round, op, lines[i]));
        expect_true(writes_since(lines[i], mark) == 1,
                    $sformatf("%s: round %0d op %0d: line %010h written back %0d times by the command, expected once", name,
                              round, op, lines[i], writes_since(lines[i], mark)));
      end
      env.drain();

      // A clean and invalidate on the idle slice must leave every write in memory
      maint_run(AKG_SLC_MAINT_OP_CLEAN_INVALIDATE, base, count, 0, $sformatf("round %0d flush", round));
      foreach (lines[i])
        expect_true(env.mem.peek(lines[i][39:6]) == expected_line(lines[i]),
                    $sformatf("%s: round %0d op %0d: line %010h in memory after the flush differs from its last write (racing %0d, written %0d edges after the command)",
                              name, round, op, lines[i], racing[i], offsets[i]));

      // Every line was dropped, so it is fetched again and reads its data
      fetched.delete();
      foreach (lines[i]) fetched.push_back(fetches_of(lines[i]));
      foreach (lines[i]) check_line(lines[i], $sformatf("%s round %0d", name, round));
      foreach (lines[i])
        expect_true(fetches_of(lines[i]) == fetched[i] + 1,
                    $sformatf("%s: round %0d: line %010h was not fetched again after the flush", name, round, lines[i]));
      akg_report::info($sformatf("%s: round %0d, op %0d, %0d racing writes over %0d cycles, DONE read after %0d",
                                 name, round, op, racing.sum() with (int'(item)), span, done_edge - start_edge));
    end

    // The writes must have met the walk from both sides
    akg_report::info($sformatf("%s: %0d racing writes reached memory with the command and %0d after it", name,
                               with_write, without_write));
    expect_true(with_write > 0 && without_write > 0,
                $sformatf("%s: the racing writes all came on one side of the steps", name));
  endtask
endclass

// A partition's WBACK counter fed by a clean and by its own evictions together
class akg_test_wback_count_meet extends akg_maint_meet_test;
  function new(akg_env env);
    super.new(env);
    name = "wback_count_meet";
  endfunction

  task read_counter(bit [11:0] addr, output bit [31:0] value);
    reg_read(addr, value);
  endtask

  task expect_counter(bit [11:0] addr, int unsigned value, string what);
    bit [31:0] got;
    reg_read(addr, got);
    expect_true(got == value, $sformatf("%s: %s reads %0d, expected %0d", name, what, got, value));
  endtask

  virtual task body();
    int unsigned count;
    bit [39:0] base;
    int unsigned first_set;
    int unsigned mark;
    int unsigned writes;
    int unsigned memory_writes;
    int unsigned gap;
    longint unsigned done_edge;
    akg_axi_burst b;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    count = 64;
    reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
    reg_write(AKG_SLC_GMASK_OFFSET(1), 2);

    for (int round = 0; round < 4; round++) begin
      first_set = $urandom_range(env.sets - count - 1);
      base = env.line_addr(40 + round, first_set);

      // One dirty line of partition 0 in group 0 and one of partition 1 in group 1 of every set
      for (int i = 0; i < count; i++) begin
        b = line_op(1, base + 40'(64 * i), -1, 0);
        send(b);
        b = line_op(1, env.line_addr(200 + 8 * round, first_set + i), -1, 1);
        send(b);
      end
      env.drain();
      for (int part = 0; part < 2; part++) begin
        reg_write(AKG_SLC_CNT_HIT_OFFSET(part), 0);
        reg_write(AKG_SLC_CNT_MISS_OFFSET(part), 0);
        reg_write(AKG_SLC_CNT_EVICT_OFFSET(part), 0);
        reg_write(AKG_SLC_CNT_WBACK_OFFSET(part), 0);
      end

      // Clean partition 0's lines into partition 1's WBACK while partition 1's writes evict its own dirty lines
      maint_prepare(base, count);
      mark = wback_line.size();
      writes = 0;
      gap = round;
      fork
        reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 1));
        for (int pass = 0; pass < 2; pass++) begin
          for (int i = 0; i < count; i++) begin
            b = line_op(1, env.line_addr(201 + 8 * round + pass, first_set + i), -1, 1);
            send(b);
            writes++;
            repeat (gap + $urandom_range(2)) @(env.sys.cb);
          end
        end
      join
      maint_wait($sformatf("round %0d", round), done_edge);
      env.drain();
      idle(20);
      memory_writes = wback_line.size() - mark;

      // Every write-back is counted once, the clean's and the evictions' alike
      expect_counter(AKG_SLC_CNT_WBACK_OFFSET(1), memory_writes, $sformatf("round %0d WBACK1", round));
      expect_true(memory_writes == count + writes,
                  $sformatf("%s: round %0d: memory took %0d write-backs, expected %0d from the clean and %0d evictions",
                            name, round, memory_writes, count, writes));
      expect_counter(AKG_SLC_CNT_EVICT_OFFSET(1), writes, $sformatf("round %0d EVICT1", round));
      expect_counter(AKG_SLC_CNT_MISS_OFFSET(1), writes, $sformatf("round %0d MISS1", round));
      expect_counter(AKG_SLC_CNT_HIT_OFFSET(1), 0, $sformatf("round %0d HIT1", round));
      expect_counter(AKG_SLC_CNT_WBACK_OFFSET(0), 0, $sformatf("round %0d WBACK0", round));
      expect_counter(AKG_SLC_CNT_EVICT_OFFSET(0), 0, $sformatf("round %0d EVICT0", round));
      akg_report::info($sformatf("%s: round %0d: %0d write-backs from the clean and %0d from evictions, one write every %0d to %0d cycles",
                                 name, round, count, writes, gap, gap + 2));
    end
  endtask
endclass

// A command written in the cycles around the end of the one before, and the MAINT_DONE cause
// cleared around that end
class akg_test_maint_meets_command extends akg_maint_meet_test;
  localparam bit [31:0] EMPTY = 32'h10;
  localparam bit [31:0] CLEAN = 32'h01;
  localparam bit [31:0] SECOND = 32'h11;
  int settle_edges;

  function new(akg_env env);
    super.new(env);
    name = "maint_meets_command";
  endfunction

  task apb_plain(longint unsigned edge_, bit [11:0] addr, bit [31:0] wdata, output bit slverr,
                 output longint unsigned done);
    wait_edge(edge_ - 3);
    env.apb.write(addr, wdata, slverr);
    done = env.apb.done_cycle;
  endtask

  // Write an empty command, then a second write `gap` edges later, and watch irq for the end of
  // the first
  task pair(longint unsigned gap, bit [11:0] addr, bit [31:0] wdata, output bit slverr, output int distance);
    longint unsigned base;
    longint unsigned first;
    longint unsigned second;
    bit unused;
    base = env.sys.cb.cycle + 10;
    fork
      watch_irq(base, base + 80);
      begin
        apb_plain(base, AKG_SLC_MAINT_CMD_OFFSET, EMPTY, unused, first);
        expect_true(!unused, $sformatf("%s: empty command refused on an idle engine", name));
        apb_plain(base + gap, addr, wdata, slverr, second);
      end
    join
    expect_true(irq_high != 0, $sformatf("%s: the empty command raised no MAINT_DONE", name));
    distance = int'(longint'(second) - (longint'(irq_high) - 2));
  endtask

  // Run a clean of one line whose write-back memory holds, point MAINT_BASE at a second dirty line
  // meanwhile, release the write-back and write a second clean `offset` edges after the first
  // one's expected end. The first round measures that end.
  task round_pair(int offset, output bit slverr, output int distance);
    bit [39:0] first;
    bit [39:0] second;
    bit [31:0] value;
    longint unsigned base;
    longint unsigned done;
    longint unsigned done_edge;
    int unsigned mark;
    bit unused;
    first = fresh_line(fresh_set());
    second = fresh_line(fresh_set());
    write_line(first);
    write_line(second);
    reg_write(IRQ_STATUS, AKG_SLC_IRQ_ALL_MASK);
    maint_prepare(first, 1);
    mark = wback_line.size();
    env.mem.hold_writes = 1;
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, CLEAN);
    while (writes_since(first, mark) == 0) idle(1);
    idle(40);
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, second[31:0]);
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(second[39:32]));
    base = env.sys.cb.cycle + 10;
    fork
      watch_irq(base, base + 200);
      release_at(base);
      apb_plain(longint'(base) + (settle_edges < 0 ? 40 : settle_edges) + offset, AKG_SLC_MAINT_CMD_OFFSET,
                SECOND, slverr, done);
    join
    expect_true(irq_high != 0, $sformatf("%s: the first clean raised no MAINT_DONE", name));
    if (settle_edges < 0) begin
      settle_edges = int'(longint'(irq_high) - 2 - longint'(base));
      akg_report::info($sformatf("%s: the first clean ends %0d edges after the release", name, settle_edges));
    end
    distance = int'(longint'(done) - (longint'(irq_high) - 2));
    idle(200);
    reg_read(AKG_SLC_MAINT_CMD_OFFSET, value);
    if (slverr)
      expect_true(value == CLEAN && writes_since(second, mark) == 0 && writes_since(first, mark) == 1,
                  $sformatf("%s: second clean refused %0d edges from the end of the first, but MAINT_CMD reads %08h and the lines were written back %0d and %0d times",
                            name, distance, value, writes_since(first, mark), writes_since(second, mark)));
    else begin
      maint_wait($sformatf("clean written %0d edges from the end", distance), done_edge);
      expect_true(value == SECOND && writes_since(second, mark) == 1 && writes_since(first, mark) == 1,
                  $sformatf("%s: second clean accepted %0d edges from the end of the first, but MAINT_CMD reads %08h and the lines were written back %0d and %0d times",
                            name, distance, value, writes_since(first, mark), writes_since(second, mark)));
    end
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
  endtask

  virtual task body();
    bit [39:0] line;
    bit slverr;
    int distance;
    bit [31:0] value;
    int unsigned refused;
    int unsigned accepted;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    line = fresh_line(fresh_set());
    reg_write(IRQ_ENABLE_ADDR, AKG_SLC_IRQ_MAINT_DONE_MASK);

    // MAINT_DONE cleared in the cycles around the cause
    for (int gap = 3; gap <= 12; gap++) begin
      reg_write(IRQ_STATUS, AKG_SLC_IRQ_ALL_MASK);
      pair(gap, IRQ_STATUS, AKG_SLC_IRQ_MAINT_DONE_MASK, slverr, distance);
      expect_true(!slverr, $sformatf("%s: IRQ_STATUS write answered PSLVERR", name));
      reg_read(IRQ_STATUS, value);
      expect_true(value[1] == (distance <= 0),
                  $sformatf("%s: MAINT_DONE cleared %0d edges from the end of the command: IRQ_STATUS %08h, expected the cause %s",
                            name, distance, value, pick(distance <= 0, "set again", "cleared")));
      akg_report::info($sformatf("%s: MAINT_DONE cleared %0d edges from the end of the command", name, distance));
    end

    // A command written while busy is refused and starts nothing, one written after the end runs.
    // The first command cleans a line whose write-back memory holds, so its end follows the release.
    refused = 0;
    accepted = 0;
    env.mem.fixed_latency = 20;
    settle_edges = -1;
    for (int offset = -4; offset <= 6; offset++) begin
      if (settle_edges < 0) round_pair(40, slverr, distance);
      round_pair(offset, slverr, distance);
      if (slverr) refused++;
      else accepted++;
      if (distance < 0) expect_true(slverr, $sformatf("%s: clean accepted %0d edges before the end of the command", name, -distance));
      if (distance > 1) expect_true(!slverr, $sformatf("%s: clean refused %0d edges after the end of the command", name, distance));
      akg_report::info($sformatf("%s: clean written %0d edges from the end of the command %s", name, distance,
                                 pick(slverr, "refused", "accepted")));
    end
    expect_true(refused > 0 && accepted > 0, $sformatf("%s: every clean was %s", name, pick(refused > 0, "refused", "accepted")));
    env.mem.fixed_latency = 0;
    reg_write(IRQ_ENABLE_ADDR, 0);
    reg_write(IRQ_STATUS, AKG_SLC_IRQ_ALL_MASK);
  endtask
endclass

// A group mask written just before and just after a partition command
class akg_test_mask_meets_command extends akg_maint_meet_test;
  function new(akg_env env);
    super.new(env);
    name = "mask_meets_command";
  endfunction

  virtual task body();
    int unsigned count;
    int unsigned first_set;
    bit [39:0] own[$];
    bit [39:0] other[$];
    int unsigned mark;
    longint unsigned done_edge;
    longint unsigned command_edge;
    longint unsigned mask_edge;
    bit [31:0] unused;
    bit new_mask;
    akg_axi_burst b;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    count = 32;
    first_set = $urandom_range(env.sets - count - 1);
    reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
    reg_write(AKG_SLC_GMASK_OFFSET(1), 2);
    for (int i = 0; i < count; i++) begin
      own.push_back(env.line_addr(300, first_set + i));
      other.push_back(env.line_addr(301, first_set + i));
    end

    // Round 0 writes the new mask three edges before MAINT_CMD, the others 3 to 5 edges after it
    for (int round = 0; round < 4; round++) begin
      new_mask = round == 0;

      // Partition 0 owns group 0 and partition 1 group 1, one dirty line each in every set
      reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
      for (int i = 0; i < count; i++) begin
        b = line_op(1, own[i], -1, 0);
        send(b);
        b = line_op(1, other[i], -1, 1);
        send(b);
      end
      env.drain();
      reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
      mark = wback_line.size();
      command_edge = env.sys.cb.cycle + 12;
      mask_edge = round == 0 ? command_edge - 3 : command_edge + 2 + longint'(round);
      fork
        apb_at(command_edge, 1, AKG_SLC_MAINT_CMD_OFFSET,
               AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_PART, 0), 4'hF, unused, command_edge);
        apb_at(mask_edge, 1, AKG_SLC_GMASK_OFFSET(0), 2, 4'hF, unused, mask_edge);
      join
      maint_wait($sformatf("round %0d", round), done_edge);

      // The command cleans the ways of the mask it found when MAINT_CMD was written
      for (int i = 0; i < count; i++) begin
        expect_true(writes_since(own[i], mark) == (new_mask ? 0 : 1),
                    $sformatf("%s: mask written %0d edges from MAINT_CMD: group 0 line %010h written back %0d times, expected %0d",
                              name, longint'(mask_edge) - longint'(command_edge), own[i], writes_since(own[i], mark),
                              new_mask ? 0 : 1));
        expect_true(writes_since(other[i], mark) == (new_mask ? 1 : 0),
                    $sformatf("%s: mask written %0d edges from MAINT_CMD: group 1 line %010h written back %0d times, expected %0d",
                              name, longint'(mask_edge) - longint'(command_edge), other[i], writes_since(other[i], mark),
                              new_mask ? 1 : 0));
      end
      akg_report::info($sformatf("%s: mask written %0d edges from MAINT_CMD, the command took %0d edges", name,
                                 longint'(mask_edge) - longint'(command_edge), done_edge - command_edge));
    end
    reg_write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4));
    reg_write(AKG_SLC_GMASK_OFFSET(1), 32'hF >> (4 - env.ways / 4));
  endtask
endclass

// Return the maintenance meeting test of the given name, or null
function automatic akg_test akg_create_maint_meet_test(string name, akg_env env);
  akg_test_clean_meets_writes clean_meets_writes;
  akg_test_wback_count_meet wback_count_meet;
  akg_test_maint_meets_command maint_meets_command;
  akg_test_mask_meets_command mask_meets_command;
  case (name)
    "clean_meets_writes": begin clean_meets_writes = new(env); return clean_meets_writes; end
    "wback_count_meet": begin wback_count_meet = new(env); return wback_count_meet; end
    "maint_meets_command": begin maint_meets_command = new(env); return maint_meets_command; end
    "mask_meets_command": begin mask_meets_command = new(env); return mask_meets_command; end
    default: return null;
  endcase
endfunction
