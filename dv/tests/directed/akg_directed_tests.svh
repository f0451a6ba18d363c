// Directed tests

class akg_directed_test extends akg_test;
  bit [7:0] shadow[bit [39:0]];
  longint unsigned fetch_cycle[$];
  bit [5:0] fetch_id[$];
  bit [33:0] fetch_line[$];
  longint unsigned wback_cycle[$];
  bit [33:0] wback_line[$];

  function new(akg_env env);
    super.new(env);
  endfunction

  // Record the bytes a write leaves, for writes whose order is fixed
  function void note_write(akg_axi_burst b);
    int unsigned low;
    int unsigned high;
    bit [39:0] beat;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      beat = b.beat_addr(i);
      beat[4:0] = 5'd0;
      for (int unsigned k = low; k <= high; k++)
        if (b.wstrb[i][k]) shadow[beat+40'(k)] = b.wdata[i][k*8+:8];
    end
  endfunction

  function bit [7:0] expected_byte(bit [39:0] addr);
    bit [511:0] value;
    if (shadow.exists(addr)) return shadow[addr];
    value = akg_initial_line(addr[39:6]);
    return value[addr[5:0]*8+:8];
  endfunction

  // Read a whole line and compare it with the recorded bytes
  task check_line(bit [39:0] addr, string what, int part = 0);
    akg_axi_burst b;
    bit [39:0] base;
    bit [7:0] got;
    int unsigned wrong;
    base = {addr[39:6], 6'd0};
    b = line_op(0, base, -1, part);
    run_one(b);
    if (!b.done || b.rdata.size() != 2) begin
      akg_report::fail($sformatf("%s: read of %010h did not complete", what, base));
      return;
    end
    if (b.rresp[0] != RESP_OKAY || b.rresp[1] != RESP_OKAY) begin
      akg_report::fail($sformatf("%s: read of %010h answered %0d %0d", what, base, b.rresp[0], b.rresp[1]));
      return;
    end
    wrong = 0;
    for (int j = 0; j < 64; j++) begin
      got = b.rdata[j/32][(j%32)*8+:8];
      if (got != expected_byte(base + 40'(j))) begin
        if (wrong == 0)
          akg_report::fail($sformatf("%s: byte %010h read %02h, expected %02h", what, base + 40'(j), got,
                                     expected_byte(base + 40'(j))));
        wrong++;
      end
    end
    if (wrong == 0) akg_report::pass();
    else akg_report::info($sformatf("%s: %0d wrong bytes in line %010h", what, wrong, base));
  endtask

  // Record fetches and write-backs on the manager port
  task watch_memory();
    fork
      forever begin
        @(negedge env.mem.vif.clk);
        if (env.mem.vif.rst_n !== 1'b1) continue;
        if (env.mem.vif.arvalid && env.mem.vif.arready) begin
          fetch_cycle.push_back(env.mem.vif.cycle);
          fetch_id.push_back(env.mem.vif.arid);
          fetch_line.push_back(env.mem.vif.araddr[39:6]);
        end
        if (env.mem.vif.awvalid && env.mem.vif.awready) begin
          wback_cycle.push_back(env.mem.vif.cycle);
          wback_line.push_back(env.mem.vif.awaddr[39:6]);
        end
      end
    join_none
  endtask

  function int unsigned fetches_of(bit [39:0] addr);
    int unsigned count = 0;
    foreach (fetch_line[i]) if (fetch_line[i] == addr[39:6]) count++;
    return count;
  endfunction

  function bit written_back(bit [39:0] addr);
    foreach (wback_line[i]) if (wback_line[i] == addr[39:6]) return 1;
    return 0;
  endfunction

  task wait_accepted(akg_axi_burst b);
    int unsigned waited = 0;
    while (!b.accepted && waited < 50000) begin
      idle(1);
      waited++;
    end
  endtask

  // Check a condition and count it
  function void expect_true(bit condition, string text);
    if (condition) akg_report::pass();
    else akg_report::fail(text);
  endfunction

  // Print a measurement in the form the test runner collects and fail the run when it is missed
  // Choose the words with if, because Verilator pads a string picked by ?: to the longer choice.
  function void report_measure(string what, real value, string unit, real target, bit at_least);
    bit met;
    string relation;
    string verdict;
    met = at_least ? value >= target : value <= target;
    if (at_least) relation = "at least";
    else relation = "at most";
    if (met) verdict = "met";
    else verdict = "MISSED";
    $display("MEASURE %s %0.2f %s target %s %0.2f %s (make test)", what, value, unit, relation, target, verdict);
    if (met) akg_report::pass();
    else akg_report::fail($sformatf("%s: %0.2f %s, target MISSED (%s %0.2f)", what, value, unit, relation, target));
  endfunction
endclass

// A write to the victim's line in the cycles right after its eviction
class akg_test_victim_rewrite extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "victim_rewrite";
  endfunction

  virtual task body();
    int unsigned groups;
    int unsigned set;
    int unsigned delay;
    bit miss_write;
    bit [39:0] victim;
    bit [39:0] newcomer;
    akg_axi_burst b;
    akg_axi_burst miss;
    akg_axi_burst rewrite;
    groups = env.ways / 4;
    env.mem.fixed_latency = 80;
    watch_memory();
    for (int round = 0; round < 16; round++) begin
      set = (37 + round * 61) % env.sets;
      delay = round % 8;
      miss_write = round >= 8;

      // Leave one dirty line at the bottom of every group of a fresh set
      for (int g = 0; g < groups; g++) begin
        b = line_op(1, env.line_addr(g + 1, set), -1, 0);
        note_write(b);
        run_one(b);
      end

      // The counter has come round to group 0, so the next miss evicts the first line
      victim = env.line_addr(1, set);
      newcomer = env.line_addr(100, set);
      if (miss_write) begin
        miss = make(1, newcomer + 40'd8, 0, 3, BURST_INCR, -1, 0);
        note_write(miss);
      end else begin
        miss = line_op(0, newcomer, -1, 0);
      end
      send(miss);
      if (delay != 0) begin
        wait_accepted(miss);
        idle(delay - 1);
      end
      rewrite = make(1, victim + 40'($urandom_range(15) * 4), 0, 2, BURST_INCR, -1, 0);
      note_write(rewrite);
      send(rewrite);

      // Read the victim only after the write miss's B. A read and a write outstanding together
      // may issue in either order, and a read hit ahead of the miss would promote the victim.
      if (miss_write) begin
        while (!miss.done) idle(1);
      end
      send(line_op(0, victim, -1, 0));
      env.drain();
      expect_true(rewrite.done && rewrite.bresp == RESP_OKAY,
                  $sformatf("victim_rewrite: write to the victim answered %0d", rewrite.bresp));
      akg_report::debug($sformatf("victim_rewrite: miss at %0d/%0d, rewrite at %0d/%0d, done %0d and %0d",
                                  miss.addr_cycle, miss.data_cycle, rewrite.addr_cycle, rewrite.data_cycle,
                                  miss.done_cycle, rewrite.done_cycle));
      foreach (fetch_line[i]) akg_report::debug($sformatf("  fetch %09h at %0d", fetch_line[i], fetch_cycle[i]));
      foreach (wback_line[i]) akg_report::debug($sformatf("  write-back %09h at %0d", wback_line[i], wback_cycle[i]));
      expect_true(written_back(victim),
                  $sformatf("victim_rewrite: round %0d, line %010h was not evicted", round, victim));

      // Every line of the set holds its last write
      check_line(victim, $sformatf("victim_rewrite round %0d victim", round));
      check_line(newcomer, $sformatf("victim_rewrite round %0d new line", round));
      for (int g = 1; g < groups; g++)
        check_line(env.line_addr(g + 1, set), $sformatf("victim_rewrite round %0d group %0d", round, g));
      akg_report::info($sformatf("victim_rewrite: round %0d done (set %0d, %s miss, delay %0d)", round, set,
                                 miss_write ? "write" : "read", delay));
    end
  endtask
endclass

// A partial and a fully strobed write to one half-line, back to back, in both orders
class akg_test_half_write_order extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "half_write_order";
  endfunction

  virtual task body();
    bit [39:0] line;
    int unsigned half;
    bit full_first;
    bit clean;
    int unsigned gap;
    akg_axi_burst prepare;
    akg_axi_burst partial;
    akg_axi_burst full;
    for (int round = 0; round < 32; round++) begin
      line = 40'h00_0B00_0000 + 40'(round * 64);
      half = round % 2;
      full_first = (round / 2) % 2;
      clean = (round / 4) % 2;
      gap = round / 8;

      // Bring the line in, clean by a read or dirty by a write
      if (clean) begin
        run_one(line_op(0, line, -1, 0));
      end else begin
        prepare = line_op(1, line, -1, 0);
        note_write(prepare);
        run_one(prepare);
      end

      // One ID keeps the two writes in order
      partial = make(1, line + 40'(half * 32), 0, 5, BURST_INCR, round, 0);
      while (partial.wstrb[0] == '1 || partial.wstrb[0] == '0) akg_fill_write(partial, 50);
      full = make(1, line + 40'(half * 32), 0, 5, BURST_INCR, round, 0);
      full.wstrb[0] = '1;
      if (full_first) begin
        note_write(full);
        note_write(partial);
        send(full);
        idle(gap);
        send(partial);
      end else begin
        note_write(partial);
        note_write(full);
        send(partial);
        idle(gap);
        send(full);
      end
      env.drain();
      expect_true(partial.bresp == RESP_OKAY && full.bresp == RESP_OKAY,
                  $sformatf("half_write_order: round %0d answered %0d and %0d", round, partial.bresp, full.bresp));
      check_line(line, $sformatf("half_write_order round %0d (%s first, half %0d, %s, gap %0d)", round,
                                 full_first ? "full" : "partial", half, clean ? "clean" : "dirty", gap));
    end
    akg_report::info("half_write_order: done");
  endtask
endclass

// Single partial writes inside streams of back-to-back read hits
class akg_test_write_among_hits extends akg_directed_test;
  // A write waits behind at most 64 open reads, one op per cycle, and the 16-entry issue queue,
  // then needs about 20 cycles for its read-modify-write and return, so 200 leaves twice that
  int unsigned bound = 200;

  // Completion bounds of the Specification chapter, Progress
  int unsigned commit_bound = 9;
  int unsigned through_bound = 15;

  // Cycles for which the hits must already flow before a bound starts
  int unsigned lead = 4;

  function new(akg_env env);
    super.new(env);
    name = "write_among_hits";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0C00_0000;
    akg_axi_burst b;
    akg_axi_burst reads[$];
    akg_axi_burst writes[$];
    longint unsigned worst;
    longint unsigned worst_completion;
    longint unsigned latency;
    longint unsigned first;
    longint unsigned last;
    string label;
    for (int i = 0; i < 32; i++) begin
      b = line_op(1, base + 40'(i * 64), -1, 0);
      note_write(b);
      send(b);
    end
    env.drain();
    akg_report::info("write_among_hits: 32 lines cached");

    for (int pass = 0; pass < 3; pass++) begin
      label = pass == 0 ? "bank" : (pass == 1 ? "line" : "through");
      akg_report::info($sformatf("write_among_hits: pass %0d (%s) starts", pass, label));

      // Pass 2 writes through partition 1, whose mask is empty, to lines outside the cache
      if (pass == 2) set_mask(1, 0);

      // Queue the read hits: pass 0 single beats to bank 0, pass 1 whole lines, pass 2 single
      // beats to either bank
      reads.delete();
      for (int i = 0; i < 2000; i++) begin
        if (pass == 0) b = make(0, base + 40'($urandom_range(31) * 64), 0, 5, BURST_INCR, -1, 0);
        else if (pass == 1) b = line_op(0, base + 40'($urandom_range(31) * 64), -1, 0);
        else b = make(0, base + 40'($urandom_range(31) * 64 + $urandom_range(1) * 32), 0, 5, BURST_INCR, -1, 0);
        reads.push_back(b);
        send(b);
      end

      // Slip single partial writes in while the hits flow
      writes.delete();
      idle(300);
      for (int k = 0; k < 8; k++) begin
        if (pass == 2)
          b = make(1, base + 40'(64 * (64 + 8 * k) + $urandom_range(15) * 4), 0, 2, BURST_INCR, 8'hf0 + k, 1);
        else
          b = make(1, base + 40'($urandom_range(31) * 64 + (pass == 0 ? 0 : $urandom_range(1) * 32) +
                                  $urandom_range(7) * 4), 0, 2, BURST_INCR, 8'hf0 + k, 0);
        note_write(b);
        writes.push_back(b);
        send(b);
        idle(150);
      end
      env.drain();

      // Check every B against WLAST and against its own start
      first = reads[0].addr_cycle;
      last = reads[reads.size()-1].addr_cycle;
      worst = 0;
      worst_completion = 0;
      foreach (writes[k]) begin
        latency = writes[k].done ? writes[k].done_cycle - writes[k].data_cycle : 64'hffff_ffff;
        if (latency > worst) worst = latency;
        expect_true(writes[k].done && latency <= bound,
                    $sformatf("write_among_hits: B of %s came %0d cycles after WLAST, bound %0d",
                              writes[k].describe(), latency, bound));
        expect_true(writes[k].bresp == RESP_OKAY,
                    $sformatf("write_among_hits: %s answered %0d", writes[k].describe(), writes[k].bresp));
        latency = check_completion(writes[k], pass == 2, first, last);
        if (latency > worst_completion) worst_completion = latency;
      end
      if (pass == 2) set_mask(1, 32'hF >> (4 - env.ways / 4));

      // Report the pass
      akg_report::info($sformatf("write_among_hits: pass %0d, %0d read hits in %0d cycles, worst B %0d cycles after WLAST",
                                 pass, reads.size(), reads[reads.size()-1].done_cycle - first, worst));
      report_measure($sformatf("write_among_hits_b_latency_%s", label), real'(worst), "cycles", real'(bound), 0);
      if (pass == 2)
        report_measure("write_among_hits_memory_b_to_b", real'(worst_completion), "cycles", real'(through_bound), 0);
      else
        report_measure($sformatf("write_among_hits_commit_to_b_%s", label), real'(worst_completion), "cycles",
                       real'(commit_bound), 0);
    end

    // Check that the writes landed
    for (int i = 0; i < 32; i++) check_line(base + 40'(i * 64), "write_among_hits");
  endtask

  task set_mask(int unsigned part, bit [31:0] groups);
    bit slverr;
    env.apb.write(AKG_SLC_GMASK_OFFSET(part), groups, slverr);
    expect_true(!slverr, $sformatf("write_among_hits: GMASK%0d write answered PSLVERR", part));
  endtask

  // Check B against the write hit's commit, or against memory's B for a write-through, and
  // return the cycles between them
  function longint unsigned check_completion(akg_axi_burst w, bit through, longint unsigned first,
                                             longint unsigned last);
    longint unsigned start;
    bit [33:0] line;
    string what;
    int unsigned limit;
    line = w.addr[39:6];
    start = 0;
    what = through ? "memory's B" : "its commit";
    limit = through ? through_bound : commit_bound;
    if (through) begin
      foreach (env.mem.writes[i])
        if (env.mem.writes[i].line == line && env.mem.writes[i].cycle >= w.data_cycle &&
            env.mem.writes[i].cycle <= w.done_cycle)
          start = env.mem.writes[i].cycle;
    end else start = akg_commit_log::find(line, w.data_cycle, w.done_cycle);
    if (!w.done) return 64'hffff_ffff;
    if (start == 0) begin
      akg_report::fail($sformatf("write_among_hits: no %s found for %s", through ? "memory write" : "commit",
                                 w.describe()));
      return 64'hffff_ffff;
    end

    // The bound only applies while the hits arrive, so the stream must span the whole wait
    expect_true(first + lead <= start && last >= w.done_cycle,
                $sformatf("write_among_hits: read hits from cycle %0d to %0d do not span %0d cycles before %s (cycle %0d) to B of %s (cycle %0d)",
                          first, last, lead, what, start, w.describe(), w.done_cycle));

    expect_true(w.done_cycle - start <= limit,
                $sformatf("write_among_hits: B of %s came %0d cycles after %s, bound %0d", w.describe(),
                          w.done_cycle - start, what, limit));
    akg_report::debug($sformatf("write_among_hits: B %0d cycles after %s", w.done_cycle - start, what));
    return w.done_cycle - start;
  endfunction
endclass

// Streaming read misses against a fixed 60-cycle memory
class akg_test_stream_turnaround extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "stream_turnaround";
  endfunction

  virtual task body();
    int unsigned lines = 3072;
    int unsigned low;
    int unsigned high;
    bit [39:0] base = 40'h00_5000_0000;
    akg_axi_burst reads[$];
    akg_axi_burst b;
    longint unsigned last_fetch[int];
    longint unsigned turnaround_sum;
    int unsigned turnaround_count;
    real span;
    real bandwidth;
    real target;
    env.mem.fixed_latency = 60;
    watch_memory();
    for (int i = 0; i < lines; i++) begin
      b = line_op(0, base + 40'(i * 64), i % 256, 0);
      reads.push_back(b);
      send(b);
    end
    env.drain();
    foreach (reads[i]) expect_true(reads[i].done && reads[i].rresp[0] == RESP_OKAY,
                                   $sformatf("stream_turnaround: %s failed", reads[i].describe()));

    // Measure between the first and last eighth to leave out the ramps
    low = lines / 8;
    high = lines - lines / 8;
    span = real'(reads[high].done_cycle - reads[low].done_cycle);
    bandwidth = real'(high - low) * 64.0 / span;
    target = env.ways == 16 ? 85.0 : 45.0;
    report_measure($sformatf("stream_miss_bandwidth_%s", env.ways == 16 ? "large" : "small"),
                   100.0 * bandwidth / 32.0, "%", target, 1);
    report_measure($sformatf("stream_miss_cycles_per_line_%s", env.ways == 16 ? "large" : "small"),
                   span / real'(high - low), "cycles", 6400.0 / (32.0 * target), 0);

    // Turnaround of an entry from one fetch to its next
    turnaround_sum = 0;
    turnaround_count = 0;
    foreach (fetch_id[i]) begin
      if (last_fetch.exists(int'(fetch_id[i]))) begin
        turnaround_sum += fetch_cycle[i] - last_fetch[int'(fetch_id[i])];
        turnaround_count++;
      end
      last_fetch[int'(fetch_id[i])] = fetch_cycle[i];
    end
    expect_true(fetch_line.size() == lines,
                $sformatf("stream_turnaround: %0d fetches for %0d missed lines", fetch_line.size(), lines));
    if (turnaround_count != 0)
      report_measure($sformatf("mshr_turnaround_%s", env.ways == 16 ? "large" : "small"),
                     real'(turnaround_sum) / real'(turnaround_count), "cycles", 68.0, 0);
    else akg_report::fail("stream_turnaround: no MSHR entry fetched twice");
  endtask
endclass

// A fill with four merged targets, reads and writes mixed, next to back-to-back hits
class akg_test_merge_four extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "merge_four";
  endfunction

  // Send a stream of read hits with IDs of their own
  task hits(bit [39:0] base, int unsigned count);
    for (int i = 0; i < count; i++) send(line_op(0, base + 40'($urandom_range(31) * 64), 8'h80 + $urandom_range(63), 0));
  endtask

  virtual task body();
    bit [39:0] hit_base = 40'h00_0D00_0000;
    bit [39:0] line;
    string pattern;
    string patterns[4] = '{"WWRR", "WRRR", "RRRRW", "WWWWR"};
    akg_axi_burst b;
    akg_axi_burst targets[$];
    env.mem.fixed_latency = 120;
    watch_memory();
    for (int i = 0; i < 32; i++) begin
      b = line_op(1, hit_base + 40'(i * 64), -1, 0);
      note_write(b);
      send(b);
    end
    env.drain();

    for (int round = 0; round < 16; round++) begin
      pattern = patterns[round % 4];
      line = 40'h00_0E00_0000 + 40'(round * 64 * 5);
      targets.delete();

      // Hits before, between and after the targets of one miss
      hits(hit_base, 24);
      for (int k = 0; k < pattern.len(); k++) begin
        if (pattern[k] == "W") begin
          b = make(1, line + 40'($urandom_range(15) * 4), 0, 2, BURST_INCR, 8'h10, 0);
          note_write(b);
        end else begin
          b = line_op(0, line, 8'h20 + k, 0);
        end
        targets.push_back(b);
        send(b);
        hits(hit_base, 2);
      end
      hits(hit_base, 24);
      env.drain();

      foreach (targets[k]) begin
        if (targets[k].write)
          expect_true(targets[k].bresp == RESP_OKAY,
                      $sformatf("merge_four: %s answered %0d", targets[k].describe(), targets[k].bresp));
        else
          expect_true(targets[k].rresp[0] == RESP_OKAY && targets[k].rresp[1] == RESP_OKAY,
                      $sformatf("merge_four: %s answered %0d %0d", targets[k].describe(), targets[k].rresp[0],
                                targets[k].rresp[1]));
      end
      expect_true(fetches_of(line) == 1,
                  $sformatf("merge_four: round %0d (%s) fetched line %010h %0d times", round, pattern, line,
                            fetches_of(line)));
      check_line(line, $sformatf("merge_four round %0d (%s)", round, pattern));
      akg_report::info($sformatf("merge_four: round %0d (%s) done, last target after %0d cycles", round, pattern,
                                 targets[targets.size()-1].done_cycle - targets[0].addr_cycle));
    end
  endtask
endclass

// Write-through answered with an error while other reads hit
class akg_test_write_through_error extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "write_through_error";
  endfunction

  function bit [1:0] worst(bit [1:0] a, bit [1:0] b);
    return a > b ? a : b;
  endfunction

  virtual task body();
    bit [39:0] hit_base = 40'h00_0F00_0000;
    bit [39:0] through_base = 40'h00_1F00_0000;
    bit [31:0] data;
    bit [31:0] all_groups;
    bit slverr;
    bit [1:0] code[24];
    int unsigned fetched;
    akg_axi_burst b;
    akg_axi_burst writes[$];
    bit [1:0] expect_resp[$];
    int unsigned earlier;
    all_groups = (32'd1 << (env.ways / 4)) - 1;
    watch_memory();

    // Partition 1 starts with every group and is then emptied
    env.apb.read(12'h084, data, slverr);
    expect_true(!slverr && data == all_groups, $sformatf("write_through_error: GMASK1 reset value %08h", data));
    env.apb.write(12'h084, 32'd0, slverr);
    expect_true(!slverr, "write_through_error: GMASK1 write answered PSLVERR");
    env.apb.read(12'h084, data, slverr);
    expect_true(!slverr && data == 0, $sformatf("write_through_error: GMASK1 reads %08h after clearing", data));

    // A write without byte lane 0 leaves the mask alone
    env.apb.write(12'h084, 32'hffff_ffff, slverr, 4'b1110);
    env.apb.read(12'h084, data, slverr);
    expect_true(!slverr && data == 0, $sformatf("write_through_error: GMASK1 reads %08h after a write without lane 0", data));

    // Read-only and unmapped addresses
    env.apb.write(12'h000, 32'h0, slverr);
    expect_true(!slverr, "write_through_error: write to ID answered PSLVERR");
    env.apb.read(12'h000, data, slverr);
    expect_true(!slverr && data == 32'h414b_4753, $sformatf("write_through_error: ID reads %08h", data));
    env.apb.read(12'h01c, data, slverr);
    expect_true(slverr && data == 0, $sformatf("write_through_error: unmapped 01c read %08h, PSLVERR %0d", data, slverr));
    env.apb.write(12'h200, 32'h1234, slverr);
    expect_true(slverr, "write_through_error: write to unmapped 200 answered without PSLVERR");

    // Cache lines for partition 0
    for (int i = 0; i < 32; i++) begin
      b = line_op(1, hit_base + 40'(i * 64), -1, 0);
      note_write(b);
      send(b);
    end
    env.drain();

    // Memory answers writes of these lines with an error or OKAY
    for (int i = 0; i < 24; i++) begin
      code[i] = i % 3 == 0 ? RESP_OKAY : (i % 3 == 1 ? RESP_SLVERR : RESP_DECERR);
      if (code[i] != RESP_OKAY) env.mem.b_error_line[(through_base >> 6) + i] = code[i];
    end

    // Read hits of partition 0 with partition 1 writes through among them
    for (int i = 0; i < 600; i++) send(line_op(0, hit_base + 40'($urandom_range(31) * 64), -1, 0));
    for (int i = 0; i < 12; i++) begin
      b = make(1, through_base + 40'(i * 64 + $urandom_range(15) * 4), 0, 2, BURST_INCR, -1, 1);
      writes.push_back(b);
      expect_resp.push_back(code[i]);
      send(b);
      idle(20);
    end

    // Two-line writes answer the highest code of their lines
    for (int i = 12; i < 24; i += 2) begin
      b = make(1, through_base + 40'(i * 64 + 32), 1, 5, BURST_INCR, -1, 1);
      writes.push_back(b);
      expect_resp.push_back(worst(code[i], code[i+1]));
      send(b);
      idle(20);
    end
    env.drain();
    foreach (writes[k])
      expect_true(writes[k].done && writes[k].bresp == expect_resp[k],
                  $sformatf("write_through_error: %s answered %0d, memory gave %0d", writes[k].describe(),
                            writes[k].bresp, expect_resp[k]));
    akg_report::info("write_through_error: write-through responses checked");

    // A partition without groups allocates nothing, so each read fetches again
    env.mem.b_error_line.delete();
    for (int i = 0; i < 24; i += 3) begin
      earlier = fetches_of(through_base + 40'(i * 64));
      run_one(line_op(0, through_base + 40'(i * 64), -1, 1));
      run_one(line_op(0, through_base + 40'(i * 64), -1, 1));
      fetched = fetches_of(through_base + 40'(i * 64)) - earlier;
      expect_true(fetched == 2, $sformatf("write_through_error: two reads of %010h fetched %0d times",
                                          through_base + 40'(i * 64), fetched));
    end

    // Partition 0 still hits and holds its data
    for (int i = 0; i < 32; i++) check_line(hit_base + 40'(i * 64), "write_through_error");
    env.apb.write(12'h084, all_groups, slverr);
    akg_report::info("write_through_error: done");
  endtask
endclass

// Return the directed test of the given name, or null
function automatic akg_test akg_create_directed_test(string name, akg_env env);
  akg_test_victim_rewrite victim_rewrite;
  akg_test_half_write_order half_write_order;
  akg_test_write_among_hits write_among_hits;
  akg_test_stream_turnaround stream_turnaround;
  akg_test_merge_four merge_four;
  akg_test_write_through_error write_through_error;
  case (name)
    "victim_rewrite": begin victim_rewrite = new(env); return victim_rewrite; end
    "half_write_order": begin half_write_order = new(env); return half_write_order; end
    "write_among_hits": begin write_among_hits = new(env); return write_among_hits; end
    "stream_turnaround": begin stream_turnaround = new(env); return stream_turnaround; end
    "merge_four": begin merge_four = new(env); return merge_four; end
    "write_through_error": begin write_through_error = new(env); return write_through_error; end
    default: return null;
  endcase
endfunction
