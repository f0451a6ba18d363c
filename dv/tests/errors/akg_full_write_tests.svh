// Uncorrectable write data under a fill without a fetch

class akg_test_full_write_flip extends akg_error_log_test;
  localparam string WDB = "u_front.u_write.u_wdb";

  // Write addresses seen on the manager port, with their poison bit
  bit [33:0] aw_line[$];
  bit aw_poison[$];

  // Lines of the read misses that last held the MSHRs
  bit [39:0] held[$];

  function new(akg_env env);
    super.new(env);
    name = "full_write_flip";
  endfunction

  function int unsigned fetch_count(bit [39:0] addr, int unsigned since);
    fetch_count = 0;
    for (int unsigned i = since; i < env.mem.fetches.size(); i++)
      if (env.mem.fetches[i].line == addr[39:6]) fetch_count++;
  endfunction

  task watch_writes();
    fork
      forever begin
        @(negedge env.mem.vif.clk);
        if (env.mem.vif.rst_n !== 1'b1) continue;
        if (env.mem.vif.awvalid && env.mem.vif.awready) begin
          aw_line.push_back(env.mem.vif.awaddr[39:6]);
          aw_poison.push_back(env.mem.vif.awuser);
        end
      end
    join_none
  endtask

  // Occupy every MSHR with a read miss whose fetch memory holds back. Each entry then keeps the
  // line it fetched in its line buffer, and a miss behind them waits with its data buffered.
  task hold_mshrs();
    int unsigned fetches;
    int unsigned waited;
    env.mem.hold_reads = 1;
    fetches = env.mem.fetches.size();
    held.delete();
    for (int unsigned i = 0; i < env.mshrs; i++) begin
      held.push_back(fresh_line(fresh_set()));
      send(line_op(0, held[i], -1, 0));
    end
    waited = 0;
    while (env.mem.fetches.size() < fetches + env.mshrs && waited < 5000) begin
      idle(1);
      waited++;
    end
    expect_true(env.mem.fetches.size() == fetches + env.mshrs,
                $sformatf("%s: %0d of %0d fetches sent to fill the MSHRs", name, env.mem.fetches.size() - fetches,
                          env.mshrs));
    idle(20);
  endtask

  // Find the buffered row of a full-line write once its data has arrived
  task wait_row(akg_axi_burst b, output int row);
    bit [63:0] words[$];
    int unsigned waited;
    line_words({b.wdata[1], b.wdata[0]}, words);
    waited = 0;
    search_row(WDB, words, 0, row);
    while (row < 0 && waited < 500) begin
      idle(1);
      waited++;
      search_row(WDB, words, 0, row);
    end
    if (row < 0) akg_report::fail($sformatf("%s: data of %s not found in the write data buffer", name, b.describe()));
  endtask

  // Read the line and name the held line whose data it returned in place of its own, if any
  task read_cached(bit [39:0] addr, string what);
    akg_axi_burst b;
    bit [511:0] got;
    b = line_op(0, addr, -1, 0);
    run_one(b);
    if (!b.done) return;
    akg_report::info($sformatf("%s: read of %010h answered %p", what, addr, b.rresp));
    if (b.rresp[0] != RESP_OKAY || b.rresp[1] != RESP_OKAY) return;
    got = {b.rdata[1], b.rdata[0]};
    foreach (held[i])
      if (got == env.mem.peek(held[i][39:6]))
        akg_report::info($sformatf("%s: read of %010h returned the data of %010h, which an MSHR fetched before", what,
                                   addr, held[i]));
  endtask

  // Pair the line's writes in memory with their write addresses, which come one at a time for a line
  // A write without poison carries every strobe, or only those of the applied half write.
  function void check_memory_writes(bit [39:0] addr, int unsigned since_aw, int unsigned since_write,
                                    bit poison_allowed, string what, bit [63:0] applied = '1);
    bit [511:0] byte_mask;
    bit poisoned[$];
    int unsigned k;
    int unsigned count;
    for (int unsigned i = since_aw; i < aw_line.size(); i++)
      if (aw_line[i] == addr[39:6]) poisoned.push_back(aw_poison[i]);
    k = 0;
    for (int unsigned i = since_write; i < env.mem.writes.size(); i++) begin
      if (env.mem.writes[i].line != addr[39:6]) continue;
      if (k < poisoned.size() && poisoned[k])
        expect_true(poison_allowed, $sformatf("%s: line %010h written to memory with poison", what, addr));
      else begin
        for (int b = 0; b < 64; b++) byte_mask[b*8+:8] = {8{env.mem.writes[i].strb[b]}};
        expect_true((env.mem.writes[i].strb == '1 || env.mem.writes[i].strb == applied) &&
                    ((env.mem.writes[i].data ^ expected_line(addr)) & byte_mask) == '0,
                    $sformatf("%s: line %010h written to memory without poison and with wrong data or strobes",
                              what, addr));
      end
      k++;
    end
    count = 0;
    foreach (poisoned[i]) if (poisoned[i]) count++;
    akg_report::info($sformatf("%s: %0d writes of %010h in memory, %0d poisoned", what, k, addr, count));
  endfunction

  // One full-line write miss behind a full MSHR file, with an optional half-line write and read
  // behind it. Kinds: 0 control, 1 flipped, 2 flipped with a half-line write behind. The half
  // write is the only applied one in kind 2, so memory takes its half alone and without poison.
  task round(int unsigned kind, bit with_read);
    akg_axi_burst full;
    akg_axi_burst half_write;
    akg_axi_burst read;
    bit [39:0] addr;
    bit [511:0] old_line;
    string what;
    int unsigned half;
    int unsigned word;
    int unsigned since_aw;
    int unsigned since_write;
    int unsigned since_fetch;
    int row;
    addr = fresh_line(fresh_set());
    old_line = env.mem.peek(addr[39:6]);
    half = $urandom_range(1);
    case (kind)
      0: what = {name, " control"};
      1: what = {name, " flipped write"};
      default: what = {name, " flipped write and half write"};
    endcase
    if (with_read) what = {what, " with a read"};
    akg_report::info($sformatf("%s: line %010h", what, addr));
    since_aw = aw_line.size();
    since_write = env.mem.writes.size();
    since_fetch = env.mem.fetches.size();

    // Queue the writes behind the held misses
    hold_mshrs();
    full = line_op(1, addr, 8'h51, 0);
    if (kind != 0) env.scoreboard.expect_write_refused(full);
    else note_write(full);
    send(full);

    // Send the others once its data is buffered, so the slice issues them behind it
    wait_row(full, row);
    idle(20);
    if (kind == 2) begin
      half_write = make(1, addr + 40'(32 * half), 0, 5, BURST_INCR, 8'h52, 0);
      half_write.wstrb[0] = '1;
      note_write(half_write);
      send(half_write);
      while (half_write.data_cycle == 0) idle(1);
      idle(2);
    end
    if (with_read) begin
      read = line_op(0, addr, 8'h53, 0);
      send(read);
    end
    if (kind != 0) env.scoreboard.may_fail[addr[39:6]] = 2'b11;
    idle(20);
    expect_true(!full.done, $sformatf("%s: write %010h completed while every MSHR was busy", what, addr));

    // Break one data or strobe word of the buffered row
    if (kind != 0) begin
      word = $urandom_range(8);
      flip_word(WDB, row, word, 2, $sformatf("word %0d of full-line write %010h", word, addr));
    end
    env.mem.hold_reads = 0;
    env.axi.wait_done(full, 50000);
    expect_true(fetch_count(addr, since_fetch) == 0, $sformatf("%s: line %010h fetched before the write's B", what, addr));
    if (kind == 2) env.axi.wait_done(half_write, 50000);
    if (with_read) env.axi.wait_done(read, 50000);
    if (kind == 0)
      expect_true(full.done && full.bresp == RESP_OKAY, $sformatf("%s: write %010h answered %0d", what, addr, full.bresp));
    else
      expect_true(full.done && full.bresp == RESP_SLVERR,
                  $sformatf("%s: write %010h answered %0d, expected SLVERR", what, addr, full.bresp));
    if (kind == 2)
      expect_true(half_write.done && half_write.bresp == RESP_OKAY,
                  $sformatf("%s: half write %010h answered %0d", what, half_write.addr, half_write.bresp));
    if (with_read && read.done) akg_report::info($sformatf("%s: read behind the writes answered %p", what, read.rresp));
    env.drain();

    // Read the line while it may still be cached, then evict its set
    idle(300);
    read_cached(addr, what);
    read_cached(addr, what);
    evict_set(env.set_of(addr));
    idle(300);
    env.scoreboard.may_fail.delete(addr[39:6]);

    // Memory keeps its copy unless an applied write needs the line written back
    check_memory_writes(addr, since_aw, since_write, 0, what,
                        (kind == 2) ? 64'hffff_ffff << (32 * half) : '1);
    if (kind == 1)
      expect_true(env.mem.peek(addr[39:6]) == old_line && !(env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]]),
                  $sformatf("%s: memory copy of %010h changed", what, addr));
    if (env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]]) begin
      read = line_op(0, addr, -1, 0);
      run_one(read);
      expect_true(read.done && read.rresp[0] == RESP_SLVERR && read.rresp[1] == RESP_SLVERR,
                  $sformatf("%s: read of poisoned line %010h answered %p", what, addr, read.rresp));
    end else begin
      check_line(addr, what);
    end

    // One WDB_UE event for the row, beside the array's reads of the stored bad words
    if (kind == 0) expect_quiet(what);
    else expect_log(WDB_UE, buffer_field(row, 2), 1, 1, what, (16'h1 << DATA_UE) | (16'h1 << FILL));
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    watch_writes();
    for (int i = 0; i < 2; i++) round(0, i);
    for (int i = 0; i < 4; i++) round(1, i % 2);
    for (int i = 0; i < 4; i++) round(2, i % 2);
    for (int i = 0; i < 2; i++) round(0, i);
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_full_write_test(string name, akg_env env);
  akg_test_full_write_flip full_write_flip;
  case (name)
    "full_write_flip": begin full_write_flip = new(env); return full_write_flip; end
    default: return null;
  endcase
endfunction
