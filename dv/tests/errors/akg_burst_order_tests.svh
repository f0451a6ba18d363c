// Refused line of a two-line write

// The slow read keeps the refused burst from being folded into the scoreboard's image before the
// check, which is how a soak run of hostile_mix met the case.
class akg_test_refused_line_order extends akg_error_test;
  int unsigned rounds_done = 0;

  function new(akg_env env);
    super.new(env);
    name = "refused_line_order";
  endfunction

  // Pick a line whose next line sits in the next set and is fresh too
  function bit [39:0] line_pair();
    int unsigned set;
    do set = fresh_set(); while (set == env.sets - 1 || used_set.exists(set + 1));
    used_set[set + 1] = 1;
    return fresh_line(set);
  endfunction

  // Give the byte that an aligned INCR write of whole 32-byte beats carries for an address
  function bit [7:0] write_byte(akg_axi_burst b, bit [39:0] addr);
    int unsigned beat;
    beat = int'((addr - b.addr) >> 5);
    return b.wdata[beat][addr[4:0]*8+:8];
  endfunction

  // Send a read miss and wait until memory has taken its address with a long latency
  task open_slow_read(output akg_axi_burst slow);
    bit [39:0] addr;
    int unsigned fetches;
    int unsigned saved;
    int unsigned waited;
    addr = fresh_line(fresh_set());
    saved = env.mem.fixed_latency;
    env.mem.fixed_latency = 4000;
    fetches = env.mem.fetches.size();
    slow = line_op(0, addr, 8'h10, 0);
    send(slow);
    waited = 0;
    while (env.mem.fetches.size() == fetches && waited < 500) begin
      idle(1);
      waited++;
    end
    env.mem.fixed_latency = saved;
    expect_true(env.mem.fetches.size() > fetches, $sformatf("%s: no fetch for the slow read of %010h", name, addr));
  endtask

  task round(bit slow_read);
    akg_axi_burst slow;
    akg_axi_burst burst;
    akg_axi_burst later;
    akg_axi_burst read;
    bit [39:0] addr;
    bit [39:0] next;
    bit [511:0] got;
    bit [511:0] expected;
    string what;
    addr = line_pair();
    next = addr + 40'd64;
    what = $sformatf("%s %s, line %010h", name, slow_read ? "with a slow read" : "control", addr);
    akg_report::info($sformatf("%s: next line %010h", what, next));

    // Cache the first line
    read = line_op(0, addr, 8'h40, 0);
    run_one(read);
    if (slow_read) open_slow_read(slow);

    // Refuse the fetch of the second line
    // One byte of that line is left unstrobed, because a full-line write miss allocates without a
    // fetch.
    env.mem.r_error_line[next[39:6]] = RESP_SLVERR;
    burst = make(1, addr, 3, 5, BURST_INCR, 8'h41, 0);
    burst.wstrb[3][0] = 1'b0;
    run_one(burst);
    env.mem.r_error_line.delete(next[39:6]);
    expect_true(burst.done && burst.bresp == RESP_SLVERR,
                $sformatf("%s: two-line write answered %0d, expected SLVERR", what, burst.bresp));

    // Overwrite the first half-line
    later = make(1, addr, 0, 5, BURST_INCR, 8'h43, 0);
    run_one(later);
    expect_true(later.done && later.bresp == RESP_OKAY,
                $sformatf("%s: half-line write answered %0d", what, later.bresp));

    // Read the line back
    read = line_op(0, addr, 8'h40, 0);
    run_one(read);
    expect_true(read.done && read.rresp[0] == RESP_OKAY && read.rresp[1] == RESP_OKAY,
                $sformatf("%s: read answered %p", what, read.rresp));
    got = {read.rdata[1], read.rdata[0]};
    for (int k = 0; k < 64; k++)
      expected[k*8+:8] = k < 32 ? write_byte(later, addr + 40'(k)) : write_byte(burst, addr + 40'(k));
    expect_true(got == expected, $sformatf("%s: read %0128h, expected %0128h", what, got, expected));
    if (slow_read) begin
      expect_true(!slow.done, $sformatf("%s: the slow read completed before the check", what));
      env.axi.wait_done(slow, 50000);
    end
    env.drain();
    akg_report::info($sformatf("%s: done", what));
    rounds_done++;
  endtask

  virtual task body();
    round(0);
    round(1);
    akg_report::info($sformatf("%s: %0d rounds done", name, rounds_done));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_burst_order_test(string name, akg_env env);
  akg_test_refused_line_order refused_line_order;
  case (name)
    "refused_line_order": begin refused_line_order = new(env); return refused_line_order; end
    default: return null;
  endcase
endfunction
