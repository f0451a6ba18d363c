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

    // Expect both reads within the testbench's progress limit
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

// Front op or fill in the shadow of the tag pipe
typedef struct {
  bit valid;
  bit fill;
  bit cancelled;
  bit [33:0] line;
  int window;
} akg_window_op;

// Allocating fill into the watched set, with the ops of that set around it
typedef struct {
  bit [33:0] line;
  int unsigned way;
  longint unsigned grant_cycle;
  longint unsigned commit_cycle;
  bit committed;
  int unsigned older;
  int unsigned replayed;
  int unsigned behind;
  bit tracked_older;
} akg_fill_window_rec;

// Fills of one set and the ops that met them, fed by the fill window monitor. An op counts as older
// when it was in T1 to T3 while the fill wrote its tag at T0, so it read the old entry and reaches
// T4 after the new tag is in the RAM.
class akg_fill_window;
  static int unsigned sets = 0;
  static int watched = -1;
  static bit [33:0] tracked;
  static akg_window_op pipe[5];
  static akg_fill_window_rec fills[$];

  static function void watch(int unsigned set_count, int unsigned set);
    sets = set_count;
    watched = int'(set);
    fills.delete();
  endfunction

  static function void stop();
    watched = -1;
  endfunction

  static function int unsigned set_of(bit [33:0] line);
    return int'(line % sets);
  endfunction

  // Index of the last recorded fill of a line, or -1
  static function int find(bit [33:0] line);
    for (int i = fills.size() - 1; i >= 0; i--) if (fills[i].line == line) return i;
    return -1;
  endfunction

  static function void observe_reset();
    foreach (pipe[k]) pipe[k].valid = 0;
  endfunction

  static function void observe(longint unsigned cycle, bit op_enter, bit [33:0] op_line, bit cmt_valid,
                               bit cmt_replay, bit fill_grant, bit fill_noalloc, bit [33:0] fill_line,
                               int unsigned fill_way, bit fill_cmt);
    akg_window_op entering;
    akg_fill_window_rec rec;
    if (sets == 0) return;

    // Advance the shadow
    for (int k = 4; k > 0; k--) pipe[k] = pipe[k-1];
    entering = '{default: 0};
    entering.window = -1;
    if (op_enter) begin
      entering.valid = 1;
      entering.line = op_line;
    end else if (fill_grant) begin
      entering.valid = 1;
      entering.fill = 1;
      entering.line = fill_line;
    end

    // Open a record for an allocating fill in the watched set and mark the ops in T1 to T3
    if (fill_grant && !fill_noalloc && watched >= 0 && set_of(fill_line) == watched) begin
      rec = '{default: 0};
      rec.line = fill_line;
      rec.way = fill_way;
      rec.grant_cycle = cycle;
      entering.window = fills.size();
      for (int k = 1; k < 4; k++)
        if (pipe[k].valid && !pipe[k].fill && !pipe[k].cancelled && set_of(pipe[k].line) == watched)
          pipe[k].window = entering.window;
      fills.push_back(rec);
    end
    pipe[0] = entering;

    // Resolve the op at T4
    if (pipe[4].valid && !pipe[4].fill && !pipe[4].cancelled && cmt_valid) begin
      if (pipe[4].window >= 0) begin
        if (cmt_replay) fills[pipe[4].window].replayed++;
        else begin
          fills[pipe[4].window].older++;
          if (pipe[4].line == tracked) fills[pipe[4].window].tracked_older = 1;
        end
      end
      if (!cmt_replay && watched >= 0 && set_of(pipe[4].line) == watched)
        foreach (fills[i]) if (fills[i].committed && cycle - fills[i].commit_cycle <= 3) fills[i].behind++;
    end
    if (pipe[4].valid && pipe[4].fill && fill_cmt && pipe[4].window >= 0) begin
      fills[pipe[4].window].committed = 1;
      fills[pipe[4].window].commit_cycle = cycle;
    end

    // Cancel every younger front op on a replay, the one entering now included
    if (cmt_valid && cmt_replay)
      for (int k = 0; k < 4; k++) if (pipe[k].valid && !pipe[k].fill) pipe[k].cancelled = 1;
    pipe[4].valid = 0;
  endfunction
endclass

// Tag repair of an older op against the fill's tag write in the same way
class akg_test_repair_against_fill extends akg_model_case_test;
  int unsigned rounds = 16;
  int unsigned fetch_release = 12;
  int unsigned through_rounds = 0;
  int unsigned window_rounds = 0;
  int unsigned a_window_rounds = 0;

  function new(akg_env env);
    super.new(env);
    name = "repair_against_fill";
  endfunction

  task round(int unsigned gap);
    akg_ram_access tags[$];
    bit [AKG_RAM_MAX_W-1:0] earlier[$];
    bit [AKG_RAM_MAX_W-1:0] original;
    bit [AKG_RAM_MAX_W-1:0] flipped;
    bit [AKG_RAM_MAX_W-1:0] row;
    akg_axi_burst stream[$];
    akg_axi_burst miss_b;
    akg_axi_burst write_a;
    akg_fill_window_rec fill;
    bit [39:0] others[$];
    bit [39:0] line_a;
    bit [39:0] line_b;
    int unsigned set;
    int unsigned entry;
    int unsigned index;
    bit write_b;
    bit through;
    bit reached;
    int found;
    int way;
    entry = tag_entry_width();
    for (int unsigned w = 0; w < env.ways; w++) begin
      tags.push_back(ram(tag_ram(w)));
      if (tags[w] == null) return;
    end

    // Fill group 0 of a fresh set with three lines raised to the top
    set = fresh_set();
    for (int i = 0; i < 3; i++) begin
      others.push_back(fresh_line(set));
      repeat (4) read_line(others[i]);
    end
    line_a = fresh_line(set);
    line_b = fresh_line(set);

    // Bring A in clean at the bottom and find its way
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
    tags[way].peek(set, flipped);

    // Miss on B, which reserves A's way, while memory holds its fetch
    env.mem.hold_reads = 1;
    write_b = 1'($urandom_range(1));
    if (write_b) miss_b = make(1, line_b + 40'(4 * $urandom_range(15)), 0, 2, BURST_INCR, 2, 0);
    else miss_b = line_op(0, line_b, 2, 0);
    send(miss_b);
    wait_fetch(line_b);
    idle(10);

    // Flip the bit again if B's own lookup repaired the entry before it reserved the way
    tags[way].peek(set, row);
    expect_true(row == flipped || row == original,
                $sformatf("%s: way %0d of set %0d changed while B's fetch was held", name, way, set));
    if (row == original) begin
      akg_report::info($sformatf("%s: B's lookup rewrote way %0d as it reserved it, bit %0d flipped again", name, way,
                                 index));
      tags[way].flip_bit(set, index);
      tags[way].peek(set, flipped);
    end

    // Hit the other lines, whose lookups must leave the reserved way's entry alone
    foreach (others[i]) read_line(others[i]);
    tags[way].peek(set, row);
    expect_true(row == flipped,
                $sformatf("%s: a lookup rewrote the entry of reserved way %0d of set %0d", name, way, set));

    // Release the fetch amid a stream of hits to the set, and write part of A gap cycles in
    akg_fill_window::watch(env.sets, set);
    akg_fill_window::tracked = line_a[39:6];
    for (int i = 0; i < 32; i++) stream.push_back(line_op(0, others[$urandom_range(2)], -1, 0));
    foreach (stream[i]) send(stream[i]);
    write_a = make(1, line_a + 40'(4 * $urandom_range(15)), 0, 2, BURST_INCR, 1, 0);
    for (int unsigned c = 0; c <= gap || c <= fetch_release; c++) begin
      if (c == fetch_release) env.mem.hold_reads = 0;
      if (c == gap) send(write_a);
      idle(1);
    end

    // Wait for everything and check the answers
    env.axi.wait_done(miss_b, 50000);
    env.axi.wait_done(write_a, 50000);
    foreach (stream[i]) env.axi.wait_done(stream[i], 50000);
    akg_fill_window::stop();
    if (write_b) begin
      expect_true(miss_b.done && miss_b.bresp == RESP_OKAY,
                  $sformatf("%s: write of B %010h answered %0d", name, line_b, miss_b.bresp));
      note_write(miss_b);
    end else expect_read(miss_b, expected_line(line_b), $sformatf("read of B %010h", line_b));
    expect_true(write_a.done && write_a.bresp == RESP_OKAY,
                $sformatf("%s: write of A %010h answered %0d", name, line_a, write_a.bresp));
    note_write(write_a);
    foreach (stream[i])
      expect_read(stream[i], expected_line(stream[i].addr), $sformatf("read of %010h in the stream", stream[i].addr));
    idle(50);

    // Find B's fill and the ops that read the old entry before its tag write
    found = akg_fill_window::find(line_b[39:6]);
    reached = 0;
    if (found < 0) akg_report::fail($sformatf("%s: no fill of B %010h seen in set %0d", name, line_b, set));
    else begin
      fill = akg_fill_window::fills[found];
      expect_true(fill.committed && fill.way == way,
                  $sformatf("%s: fill of B went to way %0d, A was in way %0d", name, fill.way, way));
      reached = fill.committed && fill.way == way && fill.older != 0;
      akg_report::info($sformatf("%s: fill of B into way %0d, %0d older ops of the set committed after its tag write%s, %0d replayed, %0d committed behind the fill",
                                 name, fill.way, fill.older, fill.tracked_older ? " (A among them)" : "", fill.replayed,
                                 fill.behind));
    end
    if (reached) window_rounds++;
    if (reached && fill.tracked_older) a_window_rounds++;

    // Count the rounds in which A was written through, as in the model's trace
    through = 0;
    foreach (env.mem.writes[i])
      if (env.mem.writes[i].line == line_a[39:6] && env.mem.writes[i].strb != '1) through = 1;
    if (through) through_rounds++;

    // Expect B's tag in the way, not A's repaired tag
    tags[way].peek(set, row);
    expect_true(row != original && row != flipped,
                $sformatf("%s: way %0d of set %0d holds A's tag again after the fill of B (gap %0d)", name, way, set,
                          gap));
    check_line(line_b, $sformatf("%s read of B", name));
    check_line(line_a, $sformatf("%s read of A", name));
    foreach (others[i]) check_line(others[i], $sformatf("%s read of %010h", name, others[i]));
    akg_report::info($sformatf("%s: gap %0d, way %0d of set %0d, tag bit %0d flipped, B %s, A %s, window %s", name,
                               gap, way, set, index, write_b ? "written" : "read",
                               through ? "written through" : "allocated", reached ? "reached" : "missed"));
  endtask

  virtual task body();
    watch_memory();
    set_groups(1);
    for (int unsigned gap = 0; gap < rounds; gap++) round(gap);
    akg_report::info($sformatf("%s: window reached in %0d of %0d rounds, by A in %0d, A written through in %0d",
                               name, window_rounds, rounds, a_window_rounds, through_rounds));
    expect_true(window_rounds != 0, $sformatf("%s: no round met the fill with an older op of its set", name));
    expect_true(a_window_rounds != 0,
                $sformatf("%s: the write of A never read the old entry and committed after the fill's tag write", name));
    expect_true(through_rounds != 0 && through_rounds != rounds,
                $sformatf("%s: A written through in %0d of %0d rounds, so the sweep missed the fill", name,
                          through_rounds, rounds));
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
