// Hostile traffic mix

`include "hostile/akg_isolation_check.svh"
`include "hostile/akg_drop_follower.svh"

class akg_test_hostile_mix extends akg_error_log_test;
  localparam int CAMERA = 0;
  localparam int WORKING = 1;
  localparam int HOSTILE = 2;

  localparam longint unsigned CAMERA_TAG = 'h1000;
  localparam longint unsigned WORKING_TAG = 'h2000;
  localparam longint unsigned OTHER_TAG = 'h3000;

  akg_isolation_check isolation;
  akg_drop_follower drops;

  int unsigned camera_part;
  int unsigned guarded_part;
  int unsigned other_parts[$];
  bit [3:0] camera_groups;
  bit [3:0] guarded_groups;
  bit [3:0] mask[4];

  // Every source works on one window of consecutive sets
  int unsigned window_first;
  int unsigned window_sets = 16;
  bit [39:0] working_lines[$];
  int unsigned frame_lines;
  int unsigned frames = 16;
  int unsigned camera_sent = 0;
  int unsigned read_error_pct = 4;
  int unsigned write_error_pct = 6;

  bit paused = 0;
  bit stopping = 0;
  semaphore apb_lock;
  akg_axi_burst open[3][$];
  bit maint_busy = 0;
  bit flipped[string];

  // Counts for the closing report
  int unsigned malformed_sent[string];
  int unsigned hostile_valid = 0;
  int unsigned flips[string];
  int unsigned commands[4][3];
  int unsigned commands_done = 0;
  int unsigned refused_commands = 0;
  int unsigned mask_writes = 0;
  int unsigned log_reads = 0;
  int unsigned counter_reads = 0;
  int unsigned flt_clears = 0;
  int unsigned flt_lines_seen = 0;

  function new(akg_env env);
    super.new(env);
    name = "hostile_mix";
    apb_lock = new(1);
  endfunction

  function bit [39:0] camera_line(int unsigned n);
    int unsigned index;
    index = n % frame_lines;
    return env.line_addr(CAMERA_TAG + index / window_sets, window_first + index % window_sets);
  endfunction

  function bit [39:0] window_line(longint unsigned tag);
    return env.line_addr(tag, window_first + $urandom_range(window_sets - 1));
  endfunction

  function int unsigned pick_other();
    return other_parts[$urandom_range(other_parts.size() - 1)];
  endfunction

  // Wait until a source has room for another burst, and hold it while the slice is reset
  task wait_room(int source, int unsigned limit);
    forever begin
      for (int i = open[source].size() - 1; i >= 0; i--) if (open[source][i].done) open[source].delete(i);
      if (!paused && open[source].size() < limit) return;
      idle(1);
    end
  endtask

  function void issue(int source, akg_axi_burst b);
    open[source].push_back(b);
    send(b);
  endfunction

  // Camera stream of whole-line writes, each line read back half a frame later
  task camera_stream();
    int unsigned total;
    int unsigned lag;
    total = frames * frame_lines;
    lag = frame_lines / 2;
    for (int unsigned n = 0; n < total; n++) begin
      wait_room(CAMERA, 24);
      issue(CAMERA, line_op(1, camera_line(n), $urandom_range(15), camera_part));
      if (n >= lag) issue(CAMERA, line_op(0, camera_line(n - lag), $urandom_range(15), camera_part));
      camera_sent = n + 1;
      if (camera_sent % frame_lines == 0)
        akg_report::info($sformatf("%s: camera frame %0d of %0d sent", name, camera_sent / frame_lines, frames));
      if ($urandom_range(15) == 0) idle($urandom_range(30));
    end
    stopping = 1;
  endtask

  // Working set of the guarded partition: line and narrow reads, partial and whole-line writes
  task working_set();
    akg_axi_burst b;
    bit [39:0] addr;
    int unsigned size;
    int unsigned kind;
    while (!stopping) begin
      wait_room(WORKING, 16);
      addr = working_lines[$urandom_range(working_lines.size() - 1)];
      kind = $urandom_range(9);
      if (kind < 5) b = line_op(0, addr, 'h20 + $urandom_range(15), guarded_part);
      else if (kind < 7) begin
        b = line_op(1, addr, 'h20 + $urandom_range(15), guarded_part);
        akg_fill_write(b, $urandom_range(1) ? 100 : 60);
      end else begin
        size = $urandom_range(5);
        addr = addr + 40'(($urandom_range(63) >> size) << size);
        b = make(kind == 9, addr, 0, size, BURST_INCR, 'h20 + $urandom_range(15), guarded_part);
      end
      issue(WORKING, b);
      if ($urandom_range(7) == 0) idle($urandom_range(20));
    end
  endtask

  // Malformed bursts of every kind, with valid bursts of other partitions on the same four IDs
  task hostile_ids();
    akg_bad_e kinds[$];
    akg_axi_burst b;
    bit [7:0] id;
    kinds = '{BAD_CROSS_4K, BAD_WRAP_LEN, BAD_WRAP_ALIGN, BAD_BURST_RSVD, BAD_OVERSIZE, BAD_FIXED_LONG,
              BAD_WLAST_EARLY, BAD_WLAST_LATE};

    // Partition fields have no value out of range in a build with four partitions
    if (env.parts < 4) begin
      kinds.push_back(BAD_PART);
      kinds.push_back(BAD_STASH_PART);
    end
    foreach (kinds[k]) malformed_sent[kinds[k].name()] = 0;
    while (!stopping) begin
      wait_room(HOSTILE, 8);
      id = 8'('h40 + $urandom_range(3));
      if ($urandom_range(9) < 4) begin
        akg_bad_e kind;
        kind = kinds[$urandom_range(kinds.size() - 1)];
        b = malformed(kind == BAD_WLAST_EARLY || kind == BAD_WLAST_LATE || kind == BAD_STASH_PART ? 1 :
                      $urandom_range(1), kind, window_line(OTHER_TAG + $urandom_range(7)));
        malformed_sent[kind.name()]++;
      end else begin
        b = random_burst($urandom_range(1), window_line(OTHER_TAG + $urandom_range(7)), 4, 8);
        b.user[1:0] = 2'(pick_other());
        if (b.user[2]) b.user[4:3] = 2'(pick_other());
        hostile_valid++;
      end
      b.id = id;
      issue(HOSTILE, b);
      if ($urandom_range(3) == 0) idle($urandom_range(40));
    end
  endtask

  // Flip bits in one 72-bit word at most once, so no word ever holds more than two flipped bits
  task flip_word_bits(string path, int unsigned row, int unsigned word, string kind);
    akg_ram_access model;
    string key;
    int unsigned first;
    int unsigned second;
    bit twice;
    model = ram(path);
    if (model == null) return;
    key = $sformatf("%s:%0d:%0d", path, row, word);
    if (flipped.exists(key)) return;
    flipped[key] = 1;
    twice = $urandom_range(1);
    first = $urandom_range(71);
    model.flip_bit(row, 72 * word + first);
    if (twice) begin
      do second = $urandom_range(71); while (second == first);
      model.flip_bit(row, 72 * word + second);
    end
    flips[{kind, twice ? " double" : " single"}]++;
  endtask

  task flip_one();
    akg_ram_access model;
    string buffers[$];
    string path;
    int unsigned set;
    int unsigned way;
    int unsigned choice;
    int unsigned entry;
    int unsigned first;
    int unsigned second;
    int unsigned copy;
    bit twice;
    set = window_first + $urandom_range(window_sets - 1);
    way = $urandom_range(env.ways - 1);
    choice = $urandom_range(9);
    twice = $urandom_range(1);
    if (choice < 4) begin
      flip_word_bits(bank_ram($urandom_range(1)), set * env.ways + way, $urandom_range(3), "data");
    end else if (choice < 6) begin
      // Flip one copy of a tag entry only, and each entry once, so that both copies are never bad
      path = tag_ram(way);
      if (flipped.exists($sformatf("tag:%0d:%0d", set, way))) return;
      model = ram(path);
      if (model == null) return;
      flipped[$sformatf("tag:%0d:%0d", set, way)] = 1;
      entry = tag_entry_width();
      copy = $urandom_range(1);
      first = $urandom_range(entry - 1);
      model.flip_bit(set, copy * entry + first);
      if (twice) begin
        do second = $urandom_range(entry - 1); while (second == first);
        model.flip_bit(set, copy * entry + second);
      end
      flips[{"tag", twice ? " double" : " single"}]++;
    end else if (choice < 7) begin
      model = ram("u_repl.u_state_ram");
      if (model == null) return;
      first = $urandom_range(model.width - 1);
      model.flip_bit(set, first);
      if (twice) begin
        do second = $urandom_range(model.width - 1); while (second == first);
        model.flip_bit(set, second);
      end
      flips[{"state", twice ? " double" : " single"}]++;
    end else begin
      buffers = '{"u_front.u_rdata.u_rdb", "u_front.u_write.u_wdb", "u_wbuf.u_data_ram", "u_wbuf.u_strb_ram",
                  "u_mshr.u_buffer_low", "u_mshr.u_buffer_high"};
      path = buffers[$urandom_range(buffers.size() - 1)];
      model = ram(path);
      if (model == null) return;
      flip_word_bits(path, $urandom_range(model.depth - 1), $urandom_range(model.width / 72 - 1), path);
    end
  endtask

  task flip_loop();
    while (!stopping) begin
      idle($urandom_range(600, 100));
      if (!paused && !stopping) flip_one();
    end
  endtask

  // Software actions over APB

  task write_mask(int unsigned part, bit [3:0] value);
    reg_write(AKG_SLC_GMASK_OFFSET(part), 32'(value));
    mask[part] = value;
    mask_writes++;
  endtask

  // Move a mask inside its own groups while misses are in flight. The guarded groups are never
  // given to another partition.
  task change_mask();
    int unsigned part;
    bit [3:0] value;
    part = $urandom_range(env.parts - 1);
    if (part == guarded_part) value = guarded_groups & 4'($urandom_range(15));
    else value = camera_groups & 4'($urandom_range(15));
    if ($urandom_range(3) != 0 && value == 0) value = part == guarded_part ? guarded_groups : camera_groups;
    write_mask(part, value);
  endtask

  task maintenance();
    bit [31:0] status;
    bit [39:0] base;
    longint unsigned lines;
    int unsigned op;
    int unsigned scope;
    int unsigned part;
    int unsigned set;
    int unsigned way;
    int unsigned choice;
    if (maint_busy) begin
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
      if (status[0]) return;
      akg_report::info($sformatf("%s: command done", name));
      expect_true(status[1], $sformatf("%s: MAINT_STATUS %08h after a command, expected DONE", name, status));
      maint_busy = 0;
      commands_done++;
    end
    op = $urandom_range(19) == 0 ? AKG_SLC_MAINT_OP_NONE : $urandom_range(3, 1);

    choice = $urandom_range(19);
    scope = choice < 9 ? AKG_SLC_MAINT_SCOPE_RANGE : choice < 15 ? AKG_SLC_MAINT_SCOPE_SETWAY : AKG_SLC_MAINT_SCOPE_PART;
    part = $urandom_range(env.parts - 1);
    set = window_first + $urandom_range(window_sets - 1);
    way = $urandom_range(env.ways - 1);
    case ($urandom_range(2))
      0: base = env.line_addr(WORKING_TAG + $urandom_range(5), set);
      1: base = env.line_addr(CAMERA_TAG + $urandom_range(frame_lines / window_sets - 1), set);
      default: base = env.line_addr(OTHER_TAG + $urandom_range(7), set);
    endcase
    lines = $urandom_range(2 * window_sets, 1);

    // Now and then walk every set with a long range
    if ($urandom_range(9) == 0) begin
      base = env.line_addr(WORKING_TAG, 0);
      lines = env.sets * 6;
    end
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, base[31:0]);
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(base[39:32]));
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, 32'(lines));
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 32'(set) | (32'(way) << AKG_SLC_MAINT_SETWAY_WAY_SHIFT));
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
    isolation.command(op, scope, base[39:6], lines, set, way, mask[part]);
    drops.dropping = op == AKG_SLC_MAINT_OP_INVALIDATE;
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(op, scope, part));
    maint_busy = 1;
    commands[op][scope]++;
    akg_report::info($sformatf("%s: command op %0d scope %0d partition %0d, base %010h, %0d lines, set %0d way %0d, mask %h",
                               name, op, scope, part, base, lines, set, way, mask[part]));
  endtask

  // A command with the reserved scope, or a partition the build lacks, must be refused
  task refused_command();
    bit [31:0] data;
    bit slverr;
    int unsigned part;
    part = env.parts < 4 && $urandom_range(1) ? $urandom_range(3, env.parts) : $urandom_range(env.parts - 1);
    if (part < env.parts) env.apb.write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD($urandom_range(3), 3, part), slverr);
    else env.apb.write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD($urandom_range(3), $urandom_range(2), part), slverr);
    expect_true(slverr, $sformatf("%s: MAINT_CMD write with the reserved scope or partition %0d was not refused", name,
                                  part));
    refused_commands++;
  endtask

  task error_log();
    bit [31:0] status;
    bit [31:0] value;
    reg_read(ERR_STATUS, status);
    reg_read(ERR_ADDR_LO, value);
    reg_read(ERR_ADDR_HI, value);
    expect_true(status[7:4] == 0 && status[31:10] == 0, $sformatf("%s: ERR_STATUS %08h has reserved bits set", name,
                                                                  status));
    for (int k = 0; k < 8; k++) begin
      reg_read(ERR_COUNT0 + 12'(4 * k), value);
      if ($urandom_range(1)) reg_write(ERR_COUNT0 + 12'(4 * k), 0);
    end
    if (status[8]) reg_write(ERR_STATUS, 32'h100);
    log_reads++;
  endtask

  task counters();
    bit [31:0] value;
    int unsigned part;
    part = $urandom_range(env.parts - 1);
    for (int k = 0; k < 4; k++) begin
      reg_read(AKG_SLC_CNT_OFFSET(part) + 12'(4 * k), value);
      if ($urandom_range(2) == 0) reg_write(AKG_SLC_CNT_OFFSET(part) + 12'(4 * k), 0);
    end
    counter_reads++;
  endtask

  task failed_lines();
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    reg_read(FLT_STATUS, status);
    expect_true(status[7:4] == 0 && status[31:9] == 0, $sformatf("%s: FLT_STATUS %08h has reserved bits set", name,
                                                                 status));
    for (int i = 0; i < 4; i++) begin
      if (!status[i]) continue;
      reg_read(AKG_SLC_FLT_LINE_LO_OFFSET(i), low);
      reg_read(AKG_SLC_FLT_LINE_HI_OFFSET(i), high);
      expect_true(low[5:0] == 0 && high[31:8] == 0,
                  $sformatf("%s: failed-line entry %0d reads %08h %08h, not a line address", name, i, high, low));
      flt_lines_seen++;
    end
    if (status[8]) begin
      reg_read(FLT_DROP_LO, low);
      reg_read(FLT_DROP_HI, high);
    end
    if ((status & 32'h10F) != 0 && $urandom_range(3) != 0) begin
      reg_write(FLT_CLEAR, status & 32'h10F);
      flt_clears++;
    end
  endtask

  task interrupts();
    bit [31:0] value;
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 32'($urandom_range(7)));
    reg_read(IRQ_STATUS, value);
    if (value != 0) reg_write(IRQ_STATUS, value);
  endtask

  task software();
    while (!stopping) begin
      idle($urandom_range(300, 50));
      apb_lock.get();
      if (!stopping)
        case ($urandom_range(9))
          0, 1: change_mask();
          2, 3, 4: maintenance();
          5: error_log();
          6: counters();
          7: failed_lines();
          8: if ($urandom_range(1)) refused_command();
          else interrupts();
          default: interrupts();
        endcase
      apb_lock.put();
    end
  endtask

  // Give each partition its groups, and arm the isolation check once no other partition can
  // allocate into the guarded groups
  task set_masks();
    for (int unsigned p = 0; p < env.parts; p++) write_mask(p, p == guarded_part ? guarded_groups : camera_groups);
    isolation.armed = 1;
  endtask

  // Reset the slice once in mid-traffic and present a read and a write in the first cycle after it
  task reset_once();
    akg_axi_burst read;
    akg_axi_burst write;
    int unsigned point;
    point = frames * frame_lines * $urandom_range(60, 30) / 100;
    while (camera_sent < point && !stopping) idle(10);
    if (stopping) return;
    paused = 1;
    apb_lock.get();

    // Keep memory from refusing the two requests, which must be answered OKAY
    env.mem.r_error_pct = 0;
    env.mem.b_error_pct = 0;
    akg_report::info($sformatf("%s: reset with %0d requests open", name, env.scoreboard.outstanding()));
    env.reset($urandom_range(20, 2));

    // Use lines no source touches, so that no poisoned copy in memory can answer them
    read = line_op(0, env.line_addr(OTHER_TAG + 9, window_first), 'h60, camera_part);
    write = line_op(1, env.line_addr(OTHER_TAG + 8, window_first), 'h61, camera_part);
    send(read);
    send(write);
    foreach (open[s]) open[s].delete();
    maint_busy = 0;
    foreach (mask[p]) mask[p] = 4'((1 << (env.ways / 4)) - 1);

    // Restore the masks during the initialization walk, before the two requests can commit
    set_masks();
    apb_lock.put();
    env.axi.wait_done(read, env.init_walk + 20000);
    env.axi.wait_done(write, 20000);
    check_after_reset(read, name);
    check_after_reset(write, name);
    env.mem.r_error_pct = read_error_pct;
    env.mem.b_error_pct = write_error_pct;
    akg_report::info($sformatf("%s: requests of the first cycle taken %0d and %0d cycles after release", name,
                               read.addr_cycle - env.release_cycle, write.addr_cycle - env.release_cycle));
    paused = 0;
  endtask

  // Wait for the running command to complete
  task finish_command();
    bit [31:0] status;
    int unsigned waited;
    if (!maint_busy) return;
    waited = 0;
    do begin
      idle(100);
      waited += 100;
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
    end while (status[0] && waited < 300000);
    expect_true(!status[0] && status[1], $sformatf("%s: MAINT_STATUS %08h %0d cycles after the traffic, expected DONE",
                                                   name, status, waited));
    maint_busy = 0;
    commands_done++;
  endtask

  // Read back every working-set line and the camera's last frame, with HIT plus MISS of every
  // partition checked against the commits, which is exact on a quiet slice
  task closing_reads();
    longint unsigned committed[4];
    bit [31:0] hit;
    bit [31:0] miss;
    int unsigned total;
    for (int unsigned p = 0; p < env.parts; p++) begin
      reg_write(AKG_SLC_CNT_HIT_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_MISS_OFFSET(p), 0);
    end
    idle(10);
    foreach (committed[p]) committed[p] = isolation.commits[p];
    total = frames * frame_lines;
    foreach (working_lines[i]) begin
      wait_room(WORKING, 16);
      issue(WORKING, line_op(0, working_lines[i], 'h20 + $urandom_range(15), guarded_part));
    end
    for (int unsigned n = total - frame_lines; n < total; n++) begin
      wait_room(CAMERA, 24);
      issue(CAMERA, line_op(0, camera_line(n), $urandom_range(15), camera_part));
    end
    env.drain(400000);
    idle(20);
    for (int unsigned p = 0; p < env.parts; p++) begin
      reg_read(AKG_SLC_CNT_HIT_OFFSET(p), hit);
      reg_read(AKG_SLC_CNT_MISS_OFFSET(p), miss);
      expect_true(longint'(hit) + longint'(miss) == isolation.commits[p] - committed[p],
                  $sformatf("%s: partition %0d counted HIT %0d and MISS %0d for %0d committed line operations", name, p,
                            hit, miss, isolation.commits[p] - committed[p]));
    end
  endtask

  function void report_counts();
    string text;
    real rate;
    text = "";
    foreach (malformed_sent[k]) text = {text, $sformatf(" %s %0d", k, malformed_sent[k])};
    akg_report::info($sformatf("%s: malformed bursts:%s, valid bursts on their IDs %0d", name, text, hostile_valid));
    text = "";
    foreach (flips[k]) text = {text, $sformatf(" %s %0d,", k, flips[k])};
    akg_report::info($sformatf("%s: flips:%s", name, text));
    text = "";
    for (int op = 0; op < 4; op++)
      for (int scope = 0; scope < 3; scope++) text = {text, $sformatf(" %0d", commands[op][scope])};
    akg_report::info($sformatf("%s: maintenance commands by op and scope:%s, %0d completed, %0d refused", name, text,
                               commands_done, refused_commands));
    akg_report::info($sformatf("%s: %0d mask writes, %0d error log reads, %0d counter reads, %0d failed lines seen, %0d table clears",
                               name, mask_writes, log_reads, counter_reads, flt_lines_seen, flt_clears));
    akg_report::info($sformatf("%s: memory answered %0d fetches with an error and refused %0d writes, %0d lines lost",
                               name, env.mem.fetch_errors.size(), env.mem.write_errors.size(),
                               env.scoreboard.lines_lost));
    akg_report::info($sformatf("%s: partition %0d allocated %0d times, evicted its own lines %0d times, lost %0d to maintenance and %0d to retires, %0d isolation failures",
                               name, guarded_part, isolation.guarded_allocations, isolation.own_evictions,
                               isolation.maintenance_drops, isolation.retires, isolation.violations));
    akg_report::info($sformatf("%s: %0d lines dropped by invalidate commands", name, drops.drops));
    rate = isolation.working_ops == 0 ? 0.0 : 100.0 * isolation.working_hits / isolation.working_ops;
    akg_report::info($sformatf("%s: working set hit %0d of %0d line operations", name, isolation.working_hits,
                               isolation.working_ops));
    $display("make test: hostile_mix working-set hits %0.2f %% (no target)", rate);
  endfunction

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;

    // Roles and groups
    camera_part = 0;
    guarded_part = 1;
    if (env.parts > 2) other_parts = '{2, 3};
    else other_parts = '{0};
    camera_groups = env.ways == 16 ? 4'b0011 : 4'b0001;
    guarded_groups = env.ways == 16 ? 4'b1100 : 4'b0010;
    window_first = $urandom_range(env.sets - window_sets);
    frame_lines = 4 * 4 * $countones(camera_groups) * window_sets;
    for (int unsigned set = window_first; set < window_first + window_sets; set++)
      for (int unsigned t = 0; t < 3 * $countones(guarded_groups); t++)
        working_lines.push_back(env.line_addr(WORKING_TAG + t, set));
    foreach (working_lines[i]) isolation.working[working_lines[i][39:6]] = 1;
    akg_report::info($sformatf("%s: sets %0d to %0d, camera frame of %0d lines, %0d working-set lines", name,
                               window_first, window_first + window_sets - 1, frame_lines, working_lines.size()));

    // Memory errors, latency and backpressure on both ports. Double flips, poisoned lines, failed
    // lines and refused misses can answer SLVERR on any read or write, so the scoreboard takes
    // SLVERR anywhere and still checks the data of every OKAY beat.
    env.scoreboard.any_read_error = 1;
    env.scoreboard.any_write_error = 1;
    env.mem.r_error_pct = read_error_pct;
    env.mem.b_error_pct = write_error_pct;
    env.mem.min_latency = 8;
    env.mem.max_latency = 150;
    env.mem.ar_ready_pct = 75;
    env.mem.aw_ready_pct = 75;
    env.mem.w_ready_pct = 75;
    env.mem.r_gap_pct = 15;
    env.mem.b_gap_pct = 15;
    env.mem.interleave = 1;
    env.axi.rready_pct = 85;
    env.axi.bready_pct = 85;

    set_masks();
    fork
      camera_stream();
      working_set();
      hostile_ids();
      flip_loop();
      software();
      reset_once();
    join

    // Let the slice settle without errors and check its end state
    apb_lock.get();
    finish_command();
    env.drain(400000);
    env.mem.r_error_pct = 0;
    env.mem.b_error_pct = 0;
    idle(3000);
    reg_write(FLT_CLEAR, 32'h10F);
    closing_reads();
    apb_lock.put();
    report_counts();
  endtask
endclass

// Return the hostile traffic test of the given name, or null
function automatic akg_test akg_create_hostile_test(string name, akg_env env);
  akg_test_hostile_mix hostile_mix;
  case (name)
    "hostile_mix": begin
      hostile_mix = new(env);
      hostile_mix.isolation = new(env.sets, env.ways, 1);
      hostile_mix.drops = new(env.scoreboard, env.mem);
      akg_commit_hub::subscribe(hostile_mix.isolation);
      akg_commit_hub::subscribe(hostile_mix.drops);
      env.monitor.subscribe(hostile_mix.drops.watch);
      return hostile_mix;
    end
    default: return null;
  endcase
endfunction
