// Test cases

class akg_test_smoke extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "smoke";
  endfunction

  virtual task body();
    akg_axi_burst b;
    run_one(line_op(1, 40'h00_0001_0000));
    run_one(line_op(0, 40'h00_0001_0000));
    run_one(line_op(0, 40'h00_0002_0040));
    b = line_op(0, 40'h00_0001_0000);
    run_one(b);
    akg_report::info($sformatf("smoke: read back %0d beats, RRESP %0d", b.rdata.size(), b.rresp[0]));
  endtask
endclass

class akg_test_bursts extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "bursts";
  endfunction

  virtual task body();
    bit [1:0] types[3] = '{BURST_FIXED, BURST_INCR, BURST_WRAP};
    int unsigned lens[4] = '{0, 1, 3, 15};
    int unsigned wrap_lens[4] = '{1, 3, 7, 15};
    bit [39:0] addr;
    akg_axi_burst w;
    akg_axi_burst r;
    int unsigned count;

    // Write then read every type, size and a spread of lengths, one at a time
    count = 0;
    foreach (types[t]) begin
      for (int size = 0; size <= 5; size++) begin
        foreach (lens[l]) begin
          addr = 40'h00_0010_0000 + 40'(count * 1024) + 40'($urandom_range(63));
          if (types[t] == BURST_WRAP) addr = (addr >> size) << size;
          w = make(1, addr, types[t] == BURST_WRAP ? wrap_lens[l] : lens[l], size, types[t]);
          r = make(0, addr, types[t] == BURST_WRAP ? wrap_lens[l] : lens[l], size, types[t]);
          run_one(w);
          run_one(r);
          count++;
        end
      end
      akg_report::info($sformatf("bursts: type %0d done, %0d pairs", types[t], count));
    end

    // Long INCR bursts up to 256 beats
    run_one(make(1, 40'h00_0020_0000, 255, 4, BURST_INCR));
    run_one(make(0, 40'h00_0020_0000, 255, 4, BURST_INCR));
    run_one(make(1, 40'h00_0020_1000 + 40'd3, 127, 5, BURST_INCR));
    run_one(make(0, 40'h00_0020_1000, 127, 5, BURST_INCR));

    // Random types and sizes with many outstanding
    for (int i = 0; i < 200; i++) send(random_burst($urandom_range(1), 40'h00_0030_0000, 48));
    env.drain();
    akg_report::info("bursts: random phase done");
  endtask
endclass

class akg_test_hit_miss extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "hit_miss";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0100_0000;

    // Read misses, then read hits
    for (int i = 0; i < 32; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
    for (int i = 0; i < 32; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
    akg_report::info("hit_miss: read misses and hits done");

    // Partial write hits, then reads
    for (int i = 0; i < 32; i++) send(make(1, base + 40'(i * 64 + $urandom_range(31)), 0, 2, BURST_INCR));
    env.drain();
    for (int i = 0; i < 32; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
    akg_report::info("hit_miss: write hits done");

    // Write whole-line misses, which allocate without a fetch, and partial ones
    for (int i = 0; i < 32; i++) send(line_op(1, base + 40'h10_0000 + 40'(i * 64)));
    for (int i = 0; i < 32; i++) send(make(1, base + 40'h20_0000 + 40'(i * 64 + 8), 0, 3, BURST_INCR));
    env.drain();
    for (int i = 0; i < 32; i++) send(line_op(0, base + 40'h10_0000 + 40'(i * 64)));
    for (int i = 0; i < 32; i++) send(line_op(0, base + 40'h20_0000 + 40'(i * 64)));
    env.drain();
    akg_report::info("hit_miss: write misses done");
  endtask
endclass

class akg_test_merges extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "merges";
  endfunction

  virtual task body();
    akg_axi_burst b;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 150; i++) begin
        b = random_burst($urandom_range(1), 40'h00_0200_0000 + 40'(round * 4096), 4, 4);
        b.id = 8'($urandom_range(15));
        send(b);
      end
      env.drain();
      akg_report::info($sformatf("merges: round %0d done", round));
    end
  endtask
endclass

class akg_test_evictions extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "evictions";
  endfunction

  virtual task body();
    int unsigned set;
    int unsigned lines;
    lines = 2 * env.ways + 4;
    for (int round = 0; round < 3; round++) begin
      set = $urandom_range(env.sets - 1);

      // Dirty more lines than the set holds, then read them all back
      for (int t = 0; t < lines; t++) send(line_op(1, env.line_addr(t + 16, set), -1, 0));
      env.drain();
      for (int t = 0; t < lines; t++) send(line_op(0, env.line_addr(t + 16, set), -1, 0));
      env.drain();

      // Clean evictions by reads alone
      for (int t = 0; t < lines; t++) send(line_op(0, env.line_addr(t + 100, set)));
      for (int t = 0; t < lines; t++) send(make(1, env.line_addr(t + 16, set) + 40'd4, 0, 2, BURST_INCR));
      env.drain();
      for (int t = 0; t < lines; t++) send(line_op(0, env.line_addr(t + 16, set)));
      env.drain();
      akg_report::info($sformatf("evictions: set %0d done", set));
    end
  endtask
endclass

class akg_test_forwarding extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "forwarding";
  endfunction

  virtual task body();
    int unsigned set;
    env.mem.min_latency = 100;
    env.mem.max_latency = 300;
    for (int round = 0; round < 4; round++) begin
      set = $urandom_range(env.sets - 1);
      for (int t = 0; t < env.ways; t++) send(line_op(1, env.line_addr(t + 1, set), -1, 0));
      env.drain();

      // Evict dirty lines and read them back while their write-backs are in flight
      for (int t = 0; t < env.ways; t++) begin
        send(line_op(0, env.line_addr(t + 1000, set), -1, 0));
        send(line_op(0, env.line_addr(t + 1, set), -1, 0));
        send(make(0, env.line_addr(t + 1, set) + 40'd32, 0, 5, BURST_INCR, -1, 0));
      end
      env.drain();
      akg_report::info($sformatf("forwarding: set %0d done", set));
    end
  endtask
endclass

class akg_test_random extends akg_test;
  int unsigned bursts = 600;
  int unsigned window_sets = 6;

  function new(akg_env env);
    super.new(env);
    name = "random";
  endfunction

  function bit [39:0] pick_base();
    int unsigned set;
    int unsigned tag;
    set = ($urandom_range(window_sets - 1) * 37) % env.sets;
    tag = $urandom_range(env.ways + env.ways / 2);
    return env.line_addr(tag, set);
  endfunction

  task traffic(int unsigned count);
    for (int i = 0; i < count; i++) begin
      send(random_burst($urandom_range(1), pick_base(), 4, 8));
      if (i % 100 == 99) akg_report::info($sformatf("%s: %0d bursts sent", name, i + 1));
      if ($urandom_range(9) == 0) idle($urandom_range(40));
      while (env.axi.pending() > 120) idle(1);
    end
  endtask

  virtual task body();
    env.mem.ar_ready_pct = 80;
    env.mem.aw_ready_pct = 80;
    env.mem.w_ready_pct = 80;
    env.mem.r_gap_pct = 10;
    env.mem.b_gap_pct = 10;
    env.mem.interleave = 1;
    env.axi.rready_pct = 90;
    env.axi.bready_pct = 90;
    traffic(bursts);
    env.drain();
  endtask
endclass

class akg_test_backpressure extends akg_test_random;
  function new(akg_env env);
    super.new(env);
    name = "backpressure";
    bursts = 300;
  endfunction

  virtual task body();
    env.mem.ar_ready_pct = 50;
    env.mem.aw_ready_pct = 50;
    env.mem.w_ready_pct = 50;
    env.mem.r_gap_pct = 30;
    env.mem.b_gap_pct = 30;
    env.axi.rready_pct = 25;
    env.axi.bready_pct = 25;
    env.axi.w_gap_pct = 30;
    traffic(bursts);
    env.drain(400000);
  endtask
endclass

class akg_test_random_init extends akg_test_random;
  function new(akg_env env);
    super.new(env);
    name = "random_init";
    bursts = 200;
  endfunction
endclass

class akg_test_reset_mid extends akg_test_random;
  bit [31:0] groups;

  function new(akg_env env);
    super.new(env);
    name = "reset_mid";
    bursts = 150;
  endfunction

  // Present a read, a write and an APB read of GMASK0 in the first cycle after reset
  task first_cycle(int round);
    akg_axi_burst read;
    akg_axi_burst write;
    bit [31:0] data;
    bit slverr;
    read = line_op(0, 40'h00_0310_0000 + 40'(round * 'h1000), -1, 0);
    write = line_op(1, 40'h00_0310_0040 + 40'(round * 'h1000), -1, 0);
    send(read);
    send(write);
    apb_first_access(0, AKG_SLC_GMASK_OFFSET(0), 0, data, slverr);
    if (!slverr && data == groups) akg_report::pass();
    else
      akg_report::fail($sformatf("reset_mid: GMASK0 read %08h%s in the first cycle after reset, expected its reset value %08h",
                                 data, slverr ? " with PSLVERR" : "", groups));
    env.axi.wait_done(read, env.init_walk + 20000);
    env.axi.wait_done(write, 20000);
    check_after_reset(read, "reset_mid");
    check_after_reset(write, "reset_mid");
    run_one(line_op(0, write.addr, -1, 0));
    akg_report::info($sformatf("reset_mid: requests of the first cycle taken %0d and %0d cycles after release",
                               read.addr_cycle - env.release_cycle, write.addr_cycle - env.release_cycle));
  endtask

  virtual task body();
    bit slverr;
    groups = (32'd1 << (env.ways / 4)) - 1;
    for (int round = 0; round < 2; round++) begin
      // Give GMASK0 a value that reset must clear
      env.apb.write(AKG_SLC_GMASK_OFFSET(0), 32'h1, slverr);
      for (int i = 0; i < 150; i++) send(random_burst($urandom_range(1), pick_base(), 4, 8));
      idle($urandom_range(600, 100));
      akg_report::info($sformatf("reset_mid: reset with %0d requests open", env.scoreboard.outstanding()));
      env.reset($urandom_range(20, 2));
      first_cycle(round);
      env.wait_ready();
      traffic(bursts);
      env.drain();
    end
  endtask
endclass

class akg_test_first_access extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "first_access";
  endfunction

  task check_init(longint unsigned released);
    longint unsigned rise[3];
    bit seen[3];
    longint unsigned limit;
    limit = longint'(env.sets) * env.ways + 2000;
    while (!(seen[0] && seen[1] && seen[2])) begin
      @(env.sys.cb);
      if (!seen[0] && env.s_vif.arready) begin seen[0] = 1; rise[0] = env.sys.cb.cycle; end
      if (!seen[1] && env.s_vif.awready) begin seen[1] = 1; rise[1] = env.sys.cb.cycle; end
      if (!seen[2] && env.s_vif.wready) begin seen[2] = 1; rise[2] = env.sys.cb.cycle; end
      if (env.sys.cb.cycle - released > limit) begin
        akg_report::fail("ARREADY, AWREADY or WREADY not asserted after initialization");
        return;
      end
    end
    akg_report::info($sformatf("first_access: ARREADY after %0d, AWREADY after %0d, WREADY after %0d cycles",
                               rise[0] - released, rise[1] - released, rise[2] - released));
    for (int i = 0; i < 3; i++) begin
      if (rise[i] - released < env.init_walk)
        akg_report::fail($sformatf("first_access: %s sampled high %0d cycles after release, inside the %0d-cycle walk",
                                   i == 0 ? "ARREADY" : i == 1 ? "AWREADY" : "WREADY", rise[i] - released, env.init_walk));
      else akg_report::pass();
    end
  endtask

  virtual task body();
    bit [39:0] addr = 40'h00_0300_0000;
    akg_axi_burst first[$];
    bit [31:0] status;
    bit slverr;
    for (int round = 0; round < 3; round++) begin
      // Present a write, reads and a STATUS read in the first cycle after reset
      env.reset(4);
      first.delete();
      first.push_back(line_op(1, addr));
      first.push_back(line_op(0, addr + 40'd128));
      first.push_back(line_op(0, addr + 40'd64));
      foreach (first[i]) send(first[i]);
      apb_first_access(0, AKG_SLC_STATUS_OFFSET, 0, status, slverr);
      if (!slverr && status == 0) akg_report::pass();
      else akg_report::fail($sformatf("first_access: STATUS read %08h%s in the first cycle after reset, expected 0", status,
                                      slverr ? " with PSLVERR" : ""));
      check_init(env.release_cycle);
      env.drain();
      check_after_reset(first[0], "first_access");
      check_after_reset(first[1], "first_access");
      run_one(line_op(0, addr));
      addr += 40'h1000;
    end
  endtask

endclass

class akg_test_malformed extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "malformed";
  endfunction

  virtual task body();
    akg_bad_e kinds[$];
    bit [39:0] base;
    akg_axi_burst b;
    kinds = '{BAD_CROSS_4K, BAD_WRAP_LEN, BAD_WRAP_ALIGN, BAD_BURST_RSVD, BAD_OVERSIZE, BAD_FIXED_LONG};
    if (env.parts < 4) kinds.push_back(BAD_PART);
    for (int round = 0; round < 3; round++) begin
      foreach (kinds[k]) begin
        base = 40'h00_0400_0000 + 40'(round * 'h10000 + k * 'h1000);
        run_one(line_op(1, base));
        run_one(line_op(1, {base[39:12], 12'hFC0}));
        run_one(malformed(0, kinds[k], base));
        run_one(malformed(1, kinds[k], base));

        // Memory must be unchanged
        run_one(line_op(0, base));
        run_one(line_op(0, {base[39:12], 12'hFC0}));
        run_one(line_op(0, base + 40'h1000));
      end
      foreach (kinds[k]) send(malformed($urandom_range(1), kinds[k], 40'h00_0500_0000 + 40'(k * 'h1000)));
      for (int i = 0; i < 40; i++) send(random_burst($urandom_range(1), 40'h00_0500_0000, 16, 4));
      env.drain();
    end

    // Write data whose WLAST disagrees with AWLEN
    for (int i = 0; i < 6; i++) begin
      base = 40'h00_0600_0000 + 40'(i * 'h1000);
      run_one(malformed(1, i % 2 ? BAD_WLAST_LATE : BAD_WLAST_EARLY, base));
      run_one(line_op(0, base));
      run_one(line_op(1, base));
      run_one(line_op(0, base));
    end
    if (env.parts < 4) begin
      run_one(malformed(1, BAD_STASH_PART, 40'h00_0700_0000));
      run_one(line_op(0, 40'h00_0700_0000));
    end
    akg_report::info("malformed: done");
  endtask
endclass

class akg_test_mem_errors extends akg_test_random;
  function new(akg_env env);
    super.new(env);
    name = "mem_errors";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0800_0000;

    // Fill errors by address on reads and partial writes, merged or not
    for (int i = 0; i < 8; i++) env.mem.r_error_line[(base >> 6) + i] = i % 2 ? RESP_SLVERR : RESP_DECERR;
    for (int i = 0; i < 8; i++) begin
      send(line_op(0, base + 40'(i * 64)));
      send(make(0, base + 40'(i * 64 + 32), 0, 5, BURST_INCR));
      send(make(1, base + 40'(i * 64 + 4), 0, 2, BURST_INCR));
    end
    env.drain();
    env.mem.r_error_line.delete();
    for (int i = 0; i < 8; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
    akg_report::info("mem_errors: errors by address done");

    // Errors by rate under random traffic
    env.mem.r_error_pct = 5;
    env.mem.b_error_pct = 2;
    traffic(300);
    env.drain();
    env.mem.r_error_pct = 0;
    env.mem.b_error_pct = 0;
    traffic(100);
    env.drain();
  endtask
endclass

class akg_test_read_hit_latency extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "read_hit_latency";
  endfunction

  virtual task body();
    akg_axi_burst b;
    longint unsigned worst = 0;
    longint unsigned latency;
    bit [39:0] base = 40'h00_0900_0000;
    for (int i = 0; i < 8; i++) run_one(line_op(1, base + 40'(i * 64)));
    for (int i = 0; i < 8; i++) run_one(line_op(0, base + 40'(i * 64)));
    for (int i = 0; i < 8; i++) begin
      idle(200);
      b = line_op(0, base + 40'(i * 64));
      run_one(b);
      latency = b.beat_cycle[0] - b.addr_cycle;
      akg_report::debug($sformatf("read hit latency %0d", latency));
      if (latency > worst) worst = latency;
    end
    measure("read-hit latency", real'(worst), 10.0, 0, "cycles");
  endtask
endclass

class akg_test_read_hit_bandwidth extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "read_hit_bandwidth";
  endfunction

  virtual task body();
    akg_axi_burst reads[$];
    akg_axi_burst b;
    bit [39:0] base = 40'h00_0A00_0000;
    longint unsigned first;
    longint unsigned last;
    longint unsigned bytes;
    for (int i = 0; i < 64; i++) send(line_op(1, base + 40'(i * 64)));
    env.drain();
    for (int i = 0; i < 64; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
    for (int i = 0; i < 1024; i++) begin
      b = line_op(0, base + 40'($urandom_range(63) * 64));
      reads.push_back(b);
      send(b);
    end
    env.drain();
    first = reads[0].addr_cycle;
    last = 0;
    bytes = 0;
    foreach (reads[i]) begin
      if (reads[i].addr_cycle < first) first = reads[i].addr_cycle;
      if (reads[i].done_cycle > last) last = reads[i].done_cycle;
      bytes += 64;
    end
    measure("read-hit bandwidth", real'(bytes) / real'(last - first + 1), 28.0, 1, "bytes/cycle");
  endtask
endclass

class akg_test_stream_miss extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "stream_miss";
  endfunction

  virtual task body();
    akg_axi_burst reads[$];
    akg_axi_burst b;
    bit [39:0] base = 40'h00_4000_0000;
    longint unsigned first;
    longint unsigned last;
    longint unsigned bytes;
    real target;
    env.mem.fixed_latency = 60;
    for (int i = 0; i < 2048; i++) begin
      b = line_op(0, base + 40'(i * 64), i % 256);
      reads.push_back(b);
      send(b);
    end
    env.drain();
    first = reads[0].addr_cycle;
    last = 0;
    bytes = 0;
    foreach (reads[i]) begin
      if (reads[i].done_cycle > last) last = reads[i].done_cycle;
      bytes += 64;
    end
    target = env.ways == 16 ? 0.85 * 32 : 0.45 * 32;
    measure($sformatf("streaming read-miss bandwidth (%s build)", env.ways == 16 ? "large" : "small"),
            real'(bytes) / real'(last - first + 1), target, 1, "bytes/cycle");
  endtask
endclass

class akg_test_partial_miss extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "partial_miss";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0B00_0000;

    // Partial write misses one at a time, then all together
    for (int i = 0; i < 8; i++) begin
      run_one(make(1, base + 40'(i * 64 + 8), 0, 3, BURST_INCR));
      akg_report::info($sformatf("partial_miss: write %0d done", i));
    end
    for (int i = 8; i < 40; i++) send(make(1, base + 40'(i * 64 + 8), 0, 3, BURST_INCR));
    env.drain();
    for (int i = 0; i < 40; i++) send(line_op(0, base + 40'(i * 64)));
    env.drain();
  endtask
endclass

class akg_test_long_bursts extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "long_bursts";
  endfunction

  virtual task body();
    bit [39:0] base = 40'h00_0C00_0000;
    int unsigned sizes[3] = '{5, 4, 5};
    int unsigned lens[3] = '{127, 255, 127};
    int unsigned offsets[3] = '{0, 0, 3};

    // Bursts of 64 lines, aligned and unaligned
    foreach (sizes[i]) begin
      run_one(make(1, base + 40'(i * 'h1000 + offsets[i]), lens[i], sizes[i], BURST_INCR));
      run_one(make(0, base + 40'(i * 'h1000 + offsets[i]), lens[i], sizes[i], BURST_INCR));
      akg_report::info($sformatf("long_bursts: %0d beats of %0d bytes at offset %0d done", lens[i] + 1, 1 << sizes[i],
                                 offsets[i]));
    end
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_test(string name, akg_env env);
  akg_test_smoke smoke;
  akg_test_bursts bursts;
  akg_test_hit_miss hit_miss;
  akg_test_merges merges;
  akg_test_evictions evictions;
  akg_test_forwarding forwarding;
  akg_test_random random;
  akg_test_backpressure backpressure;
  akg_test_random_init random_init;
  akg_test_reset_mid reset_mid;
  akg_test_first_access first_access;
  akg_test_malformed malformed;
  akg_test_mem_errors mem_errors;
  akg_test_read_hit_latency read_hit_latency;
  akg_test_read_hit_bandwidth read_hit_bandwidth;
  akg_test_stream_miss stream_miss;
  akg_test_partial_miss partial_miss;
  akg_test_long_bursts long_bursts;
  case (name)
    "smoke": begin smoke = new(env); return smoke; end
    "bursts": begin bursts = new(env); return bursts; end
    "hit_miss": begin hit_miss = new(env); return hit_miss; end
    "merges": begin merges = new(env); return merges; end
    "evictions": begin evictions = new(env); return evictions; end
    "forwarding": begin forwarding = new(env); return forwarding; end
    "random": begin random = new(env); return random; end
    "backpressure": begin backpressure = new(env); return backpressure; end
    "random_init": begin random_init = new(env); return random_init; end
    "reset_mid": begin reset_mid = new(env); return reset_mid; end
    "first_access": begin first_access = new(env); return first_access; end
    "malformed": begin malformed = new(env); return malformed; end
    "mem_errors": begin mem_errors = new(env); return mem_errors; end
    "read_hit_latency": begin read_hit_latency = new(env); return read_hit_latency; end
    "read_hit_bandwidth": begin read_hit_bandwidth = new(env); return read_hit_bandwidth; end
    "stream_miss": begin stream_miss = new(env); return stream_miss; end
    "partial_miss": begin partial_miss = new(env); return partial_miss; end
    "long_bursts": begin long_bursts = new(env); return long_bursts; end
    default: begin
      akg_test test;
      test = akg_create_directed_test(name, env);
      if (test == null) test = akg_create_reg_test(name, env);
      if (test == null) test = akg_create_error_test(name, env);
      if (test == null) test = akg_create_counter_limit_test(name, env);
      if (test == null) test = akg_create_model_case_test(name, env);
      if (test == null) test = akg_create_repl_test(name, env);
      if (test == null) test = akg_create_repl_maint_test(name, env);
      if (test == null) test = akg_create_counter_test(name, env);
      if (test == null) test = akg_create_rate_test(name, env);
      if (test == null) test = akg_create_full_write_test(name, env);
      if (test == null) test = akg_create_review_test(name, env);
      if (test == null) test = akg_create_partial_merge_test(name, env);
      if (test == null) test = akg_create_integrity_test(name, env);
      if (test == null) test = akg_create_counter_event_test(name, env);
      if (test == null) test = akg_create_meet_test(name, env);
      if (test == null) test = akg_create_maint_meet_test(name, env);
      if (test == null) test = akg_create_meet2_test(name, env);
      if (test == null) test = akg_create_log_latency_test(name, env);
      if (test == null) test = akg_create_hostile_test(name, env);
      if (test == null) test = akg_create_legal_reset_test(name, env);
      if (test == null) test = akg_create_wbuf_starve_test(name, env);
      if (test == null) test = akg_create_retire_write_test(name, env);
      if (test == null) test = akg_create_burst_order_test(name, env);
      if (test == null) test = akg_create_refused_burst_test(name, env);
      return test;
    end
  endcase
endfunction
