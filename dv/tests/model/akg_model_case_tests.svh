// Model-checking cases

class akg_model_case_test extends akg_error_test;
  function new(akg_env env);
    super.new(env);
  endfunction

  // Let partition 0 allocate in the given groups only
  task set_groups(bit [31:0] mask);
    bit slverr;
    env.apb.write(12'h080, mask, slverr);
    expect_true(!slverr, $sformatf("%s: GMASK0 write answered PSLVERR", name));
  endtask

  function bit [31:0] all_groups();
    return (32'd1 << (env.ways / 4)) - 1;
  endfunction

  task wait_fetch(bit [39:0] addr);
    int unsigned waited = 0;
    while (fetches_of(addr) == 0 && waited < 5000) begin
      idle(1);
      waited++;
    end
    if (fetches_of(addr) == 0) akg_report::fail($sformatf("%s: no fetch of %010h", name, addr));
  endtask

  task wait_write_sent(bit [39:0] addr);
    int unsigned waited = 0;
    while (!written_back(addr) && waited < 5000) begin
      idle(1);
      waited++;
    end
    if (!written_back(addr)) akg_report::fail($sformatf("%s: no write of %010h on the manager port", name, addr));
  endtask

  // Check a completed line read against an expected image, beat by beat
  function void expect_read(akg_axi_burst b, bit [511:0] value, string what);
    if (!b.done || b.rdata.size() != 2) begin
      akg_report::fail($sformatf("%s: %s did not complete", name, what));
      return;
    end
    expect_true(b.rresp[0] == RESP_OKAY && b.rresp[1] == RESP_OKAY,
                $sformatf("%s: %s answered %p", name, what, b.rresp));
    expect_true({b.rdata[1], b.rdata[0]} == value,
                $sformatf("%s: %s returned %0h, expected %0h", name, what, {b.rdata[1], b.rdata[0]}, value));
  endfunction
endclass

// Read of a line whose full-line write-through memory refuses
class akg_test_read_behind_write_through extends akg_model_case_test;
  function new(akg_env env);
    super.new(env);
    name = "read_behind_write_through";
  endfunction

  virtual task body();
    akg_axi_burst fetch;
    akg_axi_burst write;
    akg_axi_burst read;
    bit [39:0] line_a;
    bit [39:0] line_c;
    int unsigned set;
    watch_memory();
    set_groups(1);

    // Fill group 0 of the set with clean lines
    set = fresh_set();
    for (int i = 0; i < 4; i++) begin
      line_c = fresh_line(set);
      repeat (4) read_line(line_c);
    end
    idle(100);
    akg_report::info($sformatf("%s: group 0 of set %0d filled", name, set));

    // Reserve the bottom way with a miss whose fetch memory holds back
    env.mem.hold_reads = 1;
    line_c = fresh_line(set);
    fetch = line_op(0, line_c, 3, 0);
    send(fetch);
    wait_fetch(line_c);

    // Write A whole, which finds no group and goes through to memory
    line_a = fresh_line(set);
    env.mem.hold_writes = 1;
    env.mem.b_error_line[line_a[39:6]] = RESP_SLVERR;
    write = line_op(1, line_a, 1, 0);
    send(write);
    wait_write_sent(line_a);
    idle(20);
    akg_report::info($sformatf("%s: write of %010h held at memory", name, line_a));

    // Read A while memory holds the write's response, then refuse the write
    read = line_op(0, line_a, 2, 0);
    send(read);
    wait_accepted(read);
    idle(100);
    env.mem.hold_writes = 0;
    env.axi.wait_done(write, 50000);
    idle(50);
    env.mem.hold_reads = 0;
    env.axi.wait_done(read, 50000);
    env.axi.wait_done(fetch, 50000);
    env.mem.b_error_line.delete(line_a[39:6]);

    // Expect the old data on both reads of A
    expect_true(write.done && write.bresp == RESP_SLVERR,
                $sformatf("%s: write of %010h answered %0d, memory gave SLVERR", name, line_a, write.bresp));
    expect_read(read, akg_initial_line(line_a[39:6]), "read of A behind the refused write");
    check_line(line_a, $sformatf("%s later read", name));
    set_groups(all_groups());
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Read that finds no MSHR while every fill is already granted
class akg_test_park_behind_fills extends akg_model_case_test;
  function new(akg_env env);
    super.new(env);
    name = "park_behind_fills";
  endfunction

  task round(int unsigned delay);
    akg_axi_burst held[$];
    akg_axi_burst write;
    akg_axi_burst read_a;
    akg_axi_burst read_b;
    bit [39:0] line_a;
    bit [39:0] line_b;
    int unsigned set;
    int unsigned fetches;
    int unsigned waited;
    int index;

    // Make A dirty in the bottom way of group 0
    set = fresh_set();
    line_a = fresh_line(set);
    line_b = fresh_line(set);
    write_line(line_a);
    idle(50);

    // Keep every MSHR but one busy with a held fetch
    env.mem.hold_reads = 1;
    fetches = env.mem.fetches.size();
    for (int i = 0; i < env.mshrs - 1; i++) begin
      held.push_back(line_op(0, fresh_line(fresh_set()), 16 + i, 0));
      send(held[i]);
    end
    waited = 0;
    while (env.mem.fetches.size() < fetches + env.mshrs - 1 && waited < 5000) begin
      idle(1);
      waited++;
    end
    expect_true(env.mem.fetches.size() == fetches + env.mshrs - 1,
                $sformatf("%s: %0d of %0d held fetches reached memory", name, env.mem.fetches.size() - fetches,
                          env.mshrs - 1));

    // Write part of B, which evicts A and takes the last MSHR
    write = make(1, line_b + 40'(8 * $urandom_range(7)), 0, 3, BURST_INCR, 1, 0);
    note_write(write);
    send(write);
    wait_write_back(line_a, index);
    expect_true(index >= 0, $sformatf("%s: A %010h was never written back", name, line_a));

    // Read A, which now needs an MSHR, then B, and release the fetches together
    read_a = line_op(0, line_a, 1, 0);
    read_b = line_op(0, line_b, 1, 0);
    send(read_a);
    send(read_b);
    wait_accepted(read_a);
    idle(delay);
    env.mem.hold_reads = 0;

    // Expect both reads within the progress bound
    env.axi.wait_done(read_a, env.scoreboard.bound);
    env.axi.wait_done(read_b, env.scoreboard.bound);
    env.axi.wait_done(write, env.scoreboard.bound);
    foreach (held[i]) env.axi.wait_done(held[i], env.scoreboard.bound);
    expect_read(read_a, expected_line(line_a), $sformatf("read of A %010h", line_a));
    expect_read(read_b, expected_line(line_b), $sformatf("read of B %010h", line_b));
    if (read_b.done)
      expect_true(read_b.done_cycle - read_a.addr_cycle <= env.scoreboard.bound,
                  $sformatf("%s: reads of A and B took %0d cycles", name, read_b.done_cycle - read_a.addr_cycle));
    akg_report::info($sformatf("%s: release %0d cycles after the read of A, reads done in %0d cycles", name, delay,
                               read_b.done_cycle - read_a.addr_cycle));
  endtask

  virtual task body();
    int unsigned delays[8] = '{0, 1, 2, 3, 4, 6, 8, 12};
    set_groups(1);
    foreach (delays[i]) round(delays[i]);
    set_groups(all_groups());
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Tag repair of an older write against the fill's tag write in the same way
class akg_test_repair_against_fill extends akg_model_case_test;
  int unsigned through_rounds = 0;

  function new(akg_env env);
    super.new(env);
    name = "repair_against_fill";
  endfunction

  task round(int unsigned gap);
    akg_ram_access tags[$];
    bit [AKG_RAM_MAX_W-1:0] earlier[$];
    bit [AKG_RAM_MAX_W-1:0] original;
    bit [AKG_RAM_MAX_W-1:0] row;
    akg_axi_burst write_b;
    akg_axi_burst write_a;
    bit [39:0] line_a;
    bit [39:0] line_b;
    int unsigned set;
    int unsigned entry;
    int unsigned index;
    bit through;
    int way;
    entry = tag_entry_width();
    for (int unsigned w = 0; w < env.ways; w++) begin
      tags.push_back(ram(tag_ram(w)));
      if (tags[w] == null) return;
    end

    // Bring A in clean and find its way
    set = fresh_set();
    line_a = fresh_line(set);
    line_b = fresh_line(set);
    foreach (tags[w]) begin
      tags[w].peek(set, row);
      earlier.push_back(row);
    end
    read_line(line_a);
    idle(50);
    way = -1;
    foreach (tags[w]) begin
      tags[w].peek(set, row);
      if (row == earlier[w]) continue;
      if (way >= 0) akg_report::fail($sformatf("%s: read of A %010h changed ways %0d and %0d", name, line_a, way, w));
      way = w;
    end
    if (way < 0) begin
      akg_report::fail($sformatf("%s: read of A %010h changed no tag row of set %0d", name, line_a, set));
      return;
    end

    // Flip one bit of one copy of A's tag
    tags[way].peek(set, original);
    index = $urandom_range(1) * entry + $urandom_range(entry - 1);
    tags[way].flip_bit(set, index);

    // Write B whole, which takes A's way, and part of A right behind it
    write_b = line_op(1, line_b, 1, 0);
    write_a = make(1, line_a + 40'(4 * $urandom_range(15)), 0, 2, BURST_INCR, 1, 0);
    send(write_b);
    idle(gap);
    send(write_a);
    env.axi.wait_done(write_b, 50000);
    env.axi.wait_done(write_a, 50000);
    expect_true(write_b.done && write_b.bresp == RESP_OKAY,
                $sformatf("%s: write of B %010h answered %0d", name, line_b, write_b.bresp));
    expect_true(write_a.done && write_a.bresp == RESP_OKAY,
                $sformatf("%s: write of A %010h answered %0d", name, line_a, write_a.bresp));
    note_write(write_b);
    note_write(write_a);
    idle(50);

    // Count the rounds in which A was written through, as in the model's trace
    through = 0;
    foreach (env.mem.writes[i])
      if (env.mem.writes[i].line == line_a[39:6] && env.mem.writes[i].strb != '1) through = 1;
    if (through) through_rounds++;

    // Expect B's tag in the way, not A's repaired tag
    tags[way].peek(set, row);
    expect_true(row != original,
                $sformatf("%s: way %0d of set %0d holds A's tag again after the fill of B (gap %0d)", name, way, set,
                          gap));
    check_line(line_b, $sformatf("%s read of B", name));
    check_line(line_a, $sformatf("%s read of A", name));
    akg_report::info($sformatf("%s: gap %0d, way %0d of set %0d, tag bit %0d flipped, A %s", name, gap, way, set,
                               index, through ? "written through" : "allocated"));
  endtask

  virtual task body();
    set_groups(1);
    // Sweep A one cycle at a time across the fill of B. The last round written through is the
    // one in which A commits right after the fill's tag write.
    for (int unsigned gap = 0; gap < 16; gap++) round(gap);
    expect_true(through_rounds != 0 && through_rounds != 16,
                $sformatf("%s: A written through in %0d of 16 rounds, so the sweep missed the fill", name,
                          through_rounds));
    set_groups(all_groups());
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the model-case test of the given name, or null
function automatic akg_test akg_create_model_case_test(string name, akg_env env);
  akg_test_read_behind_write_through read_behind_write_through;
  akg_test_park_behind_fills park_behind_fills;
  akg_test_repair_against_fill repair_against_fill;
  case (name)
    "read_behind_write_through": begin read_behind_write_through = new(env); return read_behind_write_through; end
    "park_behind_fills": begin park_behind_fills = new(env); return park_behind_fills; end
    "repair_against_fill": begin repair_against_fill = new(env); return repair_against_fill; end
    default: return null;
  endcase
endfunction
