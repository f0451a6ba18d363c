// Maintenance test base

typedef struct {
  bit [33:0] line;
  bit write;
  int unsigned part;
  int alloc_part;
} akg_line_op_t;

class akg_maint_test extends akg_directed_test;
  akg_reg_model regs;
  akg_cache_model cache;

  // Last command and its window
  int unsigned cmd_op;
  int unsigned cmd_scope;
  int unsigned cmd_part;
  bit [39:0] cmd_base;
  longint unsigned cmd_lines;
  int unsigned cmd_set;
  int unsigned cmd_way;
  bit [3:0] cmd_mask;
  longint unsigned cmd_start;
  longint unsigned cmd_done;
  bit cmd_completed;
  int unsigned wback_mark;

  // Set when a background stream of requests has been sent
  bit stream_done;

  // Lines a finished command must have written back, and lines it must have dropped
  bit [33:0] expect_clean[$];
  bit [33:0] expect_drop[$];

  function new(akg_env env);
    super.new(env);
    regs = new(env.ways, env.sets, env.parts);
    cache = new(env.ways, env.sets, env.parts);
  endfunction

  virtual task start_up();
    super.start_up();
    regs.reset();
    cache.reset();
    regs.set(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK);
  endtask

  // Choose between two words of a message. Verilator pads the shorter of two literals in a ?:.
  function string pick(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  // Register access checked against the model

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(slverr == !regs.mapped(addr),
                $sformatf("%s: read %03h answered PSLVERR %0d, expected %0d", name, addr, slverr, !regs.mapped(addr)));
  endtask

  task reg_expect(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    bit slverr;
    akg_reg r;
    r = regs.find(addr);
    env.apb.read(addr, data, slverr);
    expect_true(slverr == (r == null) && data == value,
                $sformatf("%s: %s read %03h (%s) gave %08h%s, expected %08h%s", name, what, addr,
                          pick(r == null, "unmapped", r == null ? "" : r.name), data, pick(slverr, " with PSLVERR", ""),
                          value, pick(r == null, " with PSLVERR", "")));
  endtask

  task reg_check(bit [11:0] addr, string what);
    reg_expect(addr, regs.read_value(addr), what);
  endtask

  // Write a register and check PSLVERR against the model
  task reg_write(bit [11:0] addr, bit [31:0] data, string what, bit [3:0] strb = 4'hF);
    bit slverr;
    bit expected;
    bit started;
    akg_reg r;
    r = regs.find(addr);
    expected = regs.write(addr, data, strb, started);
    env.apb.write(addr, data, slverr, strb);
    if (started) regs.maint_busy = 1;
    expect_true(slverr == expected,
                $sformatf("%s: %s write %08h (strobes %b) to %03h (%s) answered PSLVERR %0d, expected %0d", name, what,
                          data, strb, addr, pick(r == null, "unmapped", r == null ? "" : r.name), slverr, expected));
  endtask

  // Check irq against IRQ_STATUS and IRQ_ENABLE while nothing raises a cause
  task check_irq(string what);
    bit [31:0] status;
    bit [31:0] enable;
    bit slverr;
    logic pin;
    env.apb.read(AKG_SLC_IRQ_STATUS_OFFSET, status, slverr);
    env.apb.read(AKG_SLC_IRQ_ENABLE_OFFSET, enable, slverr);
    idle(2);
    pin = env.apb_monitor.vif.irq;
    expect_true(pin === |(status & enable & AKG_SLC_IRQ_ALL_MASK),
                $sformatf("%s: %s irq is %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", name, what, pin, status, enable));
  endtask

  // Operations that complete one at a time, for the placement model

  // Run line operations, at most one per set, together, and follow them in the model. A read
  // must fetch exactly when the model has it miss.
  task run_batch(akg_line_op_t ops[$]);
    akg_axi_burst b;
    int unsigned earlier[$];
    bit miss[$];
    foreach (ops[i]) begin
      b = line_op(ops[i].write, {ops[i].line, 6'd0}, -1, ops[i].part);
      if (ops[i].alloc_part >= 0 && ops[i].alloc_part != ops[i].part && ops[i].write)
        b.user = {2'(ops[i].alloc_part), 1'b1, 2'(ops[i].part)};
      if (ops[i].write) note_write(b);
      earlier.push_back(fetches_of({ops[i].line, 6'd0}));
      miss.push_back(cache.access(ops[i].line, ops[i].write, ops[i].part, ops[i].write ? ops[i].alloc_part : -1) != 0);
      send(b);
    end
    env.drain();
    settle();
    foreach (ops[i]) begin
      if (ops[i].write) continue;
      expect_true((fetches_of({ops[i].line, 6'd0}) != earlier[i]) == miss[i],
                  $sformatf("%s: read of line %09h by partition %0d was %s, the placement model has it %s", name,
                            ops[i].line, ops[i].part, pick(fetches_of({ops[i].line, 6'd0}) != earlier[i], "fetched", "a hit"),
                            pick(miss[i], "miss", "hit")));
    end
  endtask

  task run_single(bit [33:0] line, bit write, int unsigned part, int alloc_part = -1);
    akg_line_op_t ops[$];
    ops.push_back('{line, write, part, alloc_part});
    run_batch(ops);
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

  function bit [33:0] line_of(int unsigned tag, int unsigned set);
    return 34'(env.line_addr(tag, set) >> 6);
  endfunction

  // Fill every way of the groups in the mask of a set with dirty lines of the given tags, one
  // group at a time. The mask is narrowed to one group while filling, so the partition's misses go
  // there, and each new line is read until it sits above the ways still to fill.
  task fill_dirty(int unsigned sets[$], int unsigned first_tag, int unsigned part, bit [3:0] groups_mask);
    akg_line_op_t ops[$];
    int unsigned tag;
    tag = first_tag;
    for (int g = 0; g < env.ways / 4; g++) begin
      if (!groups_mask[g]) continue;
      set_mask(part, 4'(1 << g));
      for (int k = 0; k < 4; k++) begin
        ops.delete();
        foreach (sets[s]) ops.push_back('{line_of(tag + k, sets[s]), 1'b1, part, -1});
        run_batch(ops);
        for (int r = 0; r < 3 - k; r++) begin
          ops.delete();
          foreach (sets[s]) ops.push_back('{line_of(tag + k, sets[s]), 1'b0, part, -1});
          run_batch(ops);
        end
      end
      tag += 4;
    end
    set_mask(part, groups_mask);
  endtask

  task set_mask(int unsigned part, bit [3:0] mask);
    reg_write(AKG_SLC_GMASK_OFFSET(part), 32'(mask), "GMASK");
    cache.mask[part] = mask;
  endtask

  // Commands

  // Program and start a command, and check that it is taken or refused as the model says
  task start_command(int unsigned op, int unsigned scope, int unsigned part, bit [39:0] base = 0,
                     longint unsigned lines = 0, int unsigned set = 0, int unsigned way = 0);
    prepare_command(op, scope, part, base, lines, set, way);
    issue_command();
  endtask

  // Write every register of a command but MAINT_CMD
  task prepare_command(int unsigned op, int unsigned scope, int unsigned part, bit [39:0] base = 0,
                       longint unsigned lines = 0, int unsigned set = 0, int unsigned way = 0);
    cmd_op = op;
    cmd_scope = scope;
    cmd_part = part;
    cmd_base = {base[39:6], 6'd0};
    cmd_lines = lines;
    cmd_set = set;
    cmd_way = way;
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, base[31:0], "MAINT_BASE_LO");
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(base[39:32]), "MAINT_BASE_HI");
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, 32'(lines), "MAINT_LINES");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, (32'(way) << 16) | 32'(set & 16'hFFFF), "MAINT_SETWAY");
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "MAINT_STATUS clear");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK, "IRQ_STATUS clear");
  endtask

  task issue_command();
    cmd_mask = cmd_part < env.parts ? cache.mask[cmd_part] : 0;
    wback_mark = wback_line.size();
    predict_command();
    cmd_start = env.sys.cb.cycle;
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(cmd_op, cmd_scope, cmd_part), "MAINT_CMD");
    akg_report::info($sformatf("%s: command op %0d scope %0d part %0d base %010h lines %0d set %0d way %0d started, %0d lines to write back, %0d to drop",
                               name, cmd_op, cmd_scope, cmd_part, cmd_base, cmd_lines, cmd_set, cmd_way,
                               expect_clean.size(), expect_drop.size()));
  endtask

  // Tell whether the command covers a way of the model's set
  function bit covers(int unsigned set, int unsigned way, bit [33:0] line);
    bit [33:0] first;
    first = cmd_base[39:6];
    case (cmd_scope)
      AKG_SLC_MAINT_SCOPE_RANGE: return line >= first && longint'(line - first) < cmd_lines && cmd_lines != 0;
      AKG_SLC_MAINT_SCOPE_SETWAY: return set == cmd_set && way == cmd_way;
      AKG_SLC_MAINT_SCOPE_PART: return cmd_mask[way / 4];
      default: return 0;
    endcase
  endfunction

  // Work out from the model which lines the command writes back and drops, and apply it
  function void predict_command();
    akg_set_state s;
    expect_clean.delete();
    expect_drop.delete();
    if (cmd_op == AKG_SLC_MAINT_OP_NONE) return;
    foreach (cache.state[set]) begin
      s = cache.state[set];
      for (int w = 0; w < env.ways; w++) begin
        if (!s.valid[w] || !covers(set, w, s.line[w])) continue;
        if (cmd_op != AKG_SLC_MAINT_OP_INVALIDATE && s.dirty[w]) expect_clean.push_back(s.line[w]);
        if (cmd_op != AKG_SLC_MAINT_OP_CLEAN) expect_drop.push_back(s.line[w]);
        cache.maintain(set, w, cmd_op, cmd_part);
      end
    end
  endfunction

  // Poll MAINT_STATUS until the command completes, then check DONE, BUSY and MAINT_DONE
  task wait_command(longint unsigned limit, output longint unsigned took);
    bit [31:0] status;
    bit slverr;
    bit seen_busy;
    seen_busy = 0;
    took = 0;
    cmd_completed = 0;
    forever begin
      env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
      if (status & AKG_SLC_MAINT_STATUS_BUSY_MASK) seen_busy = 1;
      if (status & AKG_SLC_MAINT_STATUS_DONE_MASK) break;
      if (!(status & AKG_SLC_MAINT_STATUS_BUSY_MASK)) begin
        akg_report::fail($sformatf("%s: MAINT_STATUS %08h, neither BUSY nor DONE %0d cycles after the command", name,
                                   status, env.sys.cb.cycle - cmd_start));
        regs.maint_busy = 0;
        return;
      end
      if (env.sys.cb.cycle - cmd_start > limit) begin
        akg_report::fail($sformatf("%s: command op %0d scope %0d still busy after %0d cycles", name, cmd_op, cmd_scope,
                                   limit));
        recover();
        return;
      end
    end
    cmd_done = env.apb.setup_cycle;
    cmd_completed = 1;
    took = cmd_done - cmd_start;
    regs.maint_busy = 0;
    expect_true(!(status & AKG_SLC_MAINT_STATUS_BUSY_MASK),
                $sformatf("%s: MAINT_STATUS %08h has BUSY with DONE", name, status));
    reg_expect(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "DONE stays until cleared");
    check_memory_at_done();
    env.apb.read(AKG_SLC_IRQ_STATUS_OFFSET, status, slverr);
    expect_true((status & AKG_SLC_IRQ_MAINT_DONE_MASK) != 0,
                $sformatf("%s: IRQ_STATUS %08h without MAINT_DONE after the command", name, status));
    check_irq("after the command");
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "MAINT_STATUS clear");
    reg_expect(AKG_SLC_MAINT_STATUS_OFFSET, 0, "DONE after W1C");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK, "IRQ_STATUS clear");
    check_irq("after clearing MAINT_DONE");
    akg_report::info($sformatf("%s: command op %0d scope %0d done in %0d cycles", name, cmd_op, cmd_scope, took));
  endtask

  // Reset the slice after a command that never ended, so that the rest of the test can run. The
  // cache is empty afterwards, so every line then reads memory's copy.
  task recover();
    bit [33:0] lines[bit [33:0]];
    bit [511:0] value;
    bit [3:0] masks[4];
    akg_report::info($sformatf("%s: resetting the slice to go on", name));
    env.reset();
    env.wait_ready();
    regs.reset();
    regs.set(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK);
    foreach (shadow[a]) lines[a[39:6]] = a[39:6];
    foreach (lines[l]) begin
      value = env.mem.peek(l);
      for (int k = 0; k < 64; k++) shadow[{l, 6'(k)}] = value[k*8+:8];
    end

    // Give the partitions their masks again
    masks = cache.mask;
    cache.reset();
    for (int p = 0; p < env.parts; p++) set_mask(p, masks[p]);
    expect_clean.delete();
    expect_drop.delete();
  endtask

  task run_command(int unsigned op, int unsigned scope, int unsigned part, bit [39:0] base = 0,
                   longint unsigned lines = 0, int unsigned set = 0, int unsigned way = 0,
                   longint unsigned limit = 0);
    longint unsigned took;
    if (limit == 0) limit = 20 * longint'(env.sets) + 20000;
    start_command(op, scope, part, base, lines, set, way);
    wait_command(limit, took);
  endtask

  // Memory must hold the latest data of every line the command cleaned when DONE is read
  function void check_memory_at_done();
    bit [511:0] want;
    bit [511:0] got;
    foreach (expect_clean[i]) begin
      want = expected_line(expect_clean[i]);
      got = env.mem.peek(expect_clean[i]);
      expect_true(got == want, $sformatf("%s: line %09h in memory differs from its last write when DONE is read %0d cycles after the command (byte %0d, %s)",
                                         name, expect_clean[i], cmd_done - cmd_start, first_difference(got, want),
                                         write_back_times(expect_clean[i])));
    end
  endfunction

  // Apply the bytes that a write leaves in one line
  function bit [511:0] write_applied(bit [511:0] value, akg_axi_burst b, bit [33:0] line);
    int unsigned low;
    int unsigned high;
    bit [39:0] beat;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      beat = b.beat_addr(i);
      if (beat[39:6] != line) continue;
      for (int unsigned k = low; k <= high; k++)
        if (b.wstrb[i][k]) value[{beat[5], 5'(k)}*8+:8] = b.wdata[i][k*8+:8];
    end
    return value;
  endfunction

  // List the write-backs of a line since the command started, in cycles from its start
  function string write_back_times(bit [33:0] line);
    string text;
    text = "";
    for (int i = wback_mark; i < wback_line.size(); i++)
      if (wback_line[i] == line) text = {text, $sformatf(" %0d", longint'(wback_cycle[i]) - longint'(cmd_start))};
    if (text == "") return "no write-back address yet";
    return {"write-back address at", text};
  endfunction

  function bit [511:0] expected_line(bit [33:0] line);
    bit [511:0] value;
    for (int k = 0; k < 64; k++) value[k*8+:8] = expected_byte({line, 6'(k)});
    return value;
  endfunction

  function int first_difference(bit [511:0] a, bit [511:0] b);
    for (int k = 0; k < 64; k++) if (a[k*8+:8] != b[k*8+:8]) return k;
    return -1;
  endfunction

  // Check write-backs in the window of an idle command: exactly the lines expected, once each
  function void check_write_backs();
    int unsigned count[bit [33:0]];
    bit wanted[bit [33:0]];
    if (!cmd_completed) return;
    foreach (expect_clean[i]) wanted[expect_clean[i]] = 1;
    for (int i = wback_mark; i < wback_line.size(); i++) begin
      if (wback_cycle[i] < cmd_start) continue;
      if (!count.exists(wback_line[i])) count[wback_line[i]] = 0;
      count[wback_line[i]]++;
      if (!wanted.exists(wback_line[i]))
        akg_report::fail($sformatf("%s: line %09h written back by command op %0d scope %0d, which must leave it", name,
                                   wback_line[i], cmd_op, cmd_scope));
    end
    foreach (wanted[l])
      expect_true(count.exists(l) && count[l] == 1,
                  $sformatf("%s: line %09h written back %0d times by command op %0d scope %0d, expected once", name, l,
                            count.exists(l) ? count[l] : 0, cmd_op, cmd_scope));
  endfunction

  // Take memory's copy of every line the command dropped, in the scoreboard and in the shadow
  function void take_dropped();
    if (!cmd_completed) return;
    foreach (expect_drop[i]) take_memory(expect_drop[i]);
  endfunction

  function void take_memory(bit [33:0] line);
    akg_line_set images;
    bit [511:0] value;
    value = env.mem.peek(line);
    images = new();
    images.images.push_back('{value, 64'd0});
    env.scoreboard.image[line] = images;
    for (int k = 0; k < 64; k++) shadow[{line, 6'(k)}] = value[k*8+:8];
  endfunction

  // Read a line and check its data and whether it had to be fetched, from the model
  task verify_line(bit [33:0] line, int unsigned part, string what);
    int unsigned earlier;
    bit resident;
    resident = cache.find(line) >= 0;
    earlier = fetches_of({line, 6'd0});
    check_line({line, 6'd0}, what, part);
    void'(cache.access(line, 0, part));
    settle();
    expect_true((fetches_of({line, 6'd0}) != earlier) == !resident,
                $sformatf("%s: %s line %09h was %s, expected %s", name, what, line,
                          pick(fetches_of({line, 6'd0}) != earlier, "fetched", "hit"), pick(resident, "a hit", "a fetch")));
  endtask

  // Compare the counters of every partition with the model
  task check_counters(string what);
    for (int p = 0; p < env.parts; p++) begin
      reg_expect(AKG_SLC_CNT_HIT_OFFSET(p), 32'(cache.hits[p]), $sformatf("%s HIT%0d", what, p));
      reg_expect(AKG_SLC_CNT_MISS_OFFSET(p), 32'(cache.misses[p]), $sformatf("%s MISS%0d", what, p));
      reg_expect(AKG_SLC_CNT_EVICT_OFFSET(p), 32'(cache.evicts[p]), $sformatf("%s EVICT%0d", what, p));
      reg_expect(AKG_SLC_CNT_WBACK_OFFSET(p), 32'(cache.wbacks[p]), $sformatf("%s WBACK%0d", what, p));
    end
  endtask

  task clear_counters();
    for (int p = 0; p < env.parts; p++) begin
      reg_write(AKG_SLC_CNT_HIT_OFFSET(p), 32'h0, "clear");
      reg_write(AKG_SLC_CNT_MISS_OFFSET(p), 32'h0, "clear");
      reg_write(AKG_SLC_CNT_EVICT_OFFSET(p), 32'h0, "clear");
      reg_write(AKG_SLC_CNT_WBACK_OFFSET(p), 32'h0, "clear");
    end
    cache.clear_counts();
  endtask
endclass
