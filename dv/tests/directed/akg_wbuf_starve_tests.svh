// Write-back progress under forwarded reads

class akg_test_wbuf_forward_starve extends akg_directed_test;
  // Evicted lines, the counted cycle at which memory took each, and whether it did
  bit [39:0] lines[$];
  longint unsigned landed_at[$];
  bit landed[$];
  int unsigned landed_count = 0;

  // Cycles since WREADY rose that the progress rule counts, and the wall cycle of the rise
  longint unsigned counted = 0;
  longint unsigned rise_cycle = 0;
  bit counting = 0;
  bit late_reported = 0;

  // Clean command, when the build runs one
  bit clean_sent = 0;
  bit clean_done = 0;
  longint unsigned clean_start = 0;
  longint unsigned clean_counted = 0;
  longint unsigned clean_wall = 0;
  bit clean_late = 0;

  // Read agent
  bit reading = 0;
  int unsigned reads_sent = 0;
  akg_axi_burst reads[$];

  function new(akg_env env);
    super.new(env);
    name = "wbuf_forward_starve";
  endfunction

  task apb_write(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    env.apb.write(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: APB write of %03h answered PSLVERR", name, addr));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: APB read of %03h answered PSLVERR", name, addr));
  endtask

  // Tell whether the progress rule leaves the cycle out, because memory owes an answer or either
  // side holds off a handshake
  function bit stalled();
    return !env.mem.idle() || (env.mem.vif.arvalid && !env.mem.vif.arready) ||
           (env.mem.vif.awvalid && !env.mem.vif.awready) || (env.mem.vif.wvalid && !env.mem.vif.wready) ||
           (env.s_vif.rvalid && !env.s_vif.rready) || (env.s_vif.bvalid && !env.s_vif.bready);
  endfunction

  function string unsent();
    string text;
    text = "";
    foreach (lines[i]) begin
      if (landed[i]) continue;
      if (text != "") text = {text, " "};
      text = {text, $sformatf("L%0d", i)};
    end
    return text;
  endfunction

  // Count cycles from the rise of WREADY, note each evicted line as memory takes it, and fail
  // once the bound passes with a line still unsent or the clean still busy
  task watch_progress(int unsigned since_write);
    int unsigned seen;
    seen = since_write;
    fork
      forever begin
        @(negedge env.mem.vif.clk);
        if (!counting) continue;
        while (seen < env.mem.writes.size()) begin
          foreach (lines[i]) begin
            if (landed[i] || env.mem.writes[seen].line != lines[i][39:6]) continue;
            landed[i] = 1;
            landed_at[i] = counted;
            landed_count++;
            akg_report::info($sformatf("%s: L%0d (%010h) in memory %0d cycles after WREADY rose, %0d counted", name, i,
                                       lines[i], env.mem.vif.cycle - rise_cycle, counted));
          end
          seen++;
        end
        if (!stalled()) counted++;
        if (counted > env.scoreboard.bound && landed_count < lines.size() && !late_reported) begin
          late_reported = 1;
          akg_report::fail($sformatf("%s: %0d of %0d evicted lines (%s) not in memory %0d counted cycles (%0d cycles) after WREADY rose, bound %0d",
                                     name, lines.size() - landed_count, lines.size(), unsent(), counted,
                                     env.mem.vif.cycle - rise_cycle, env.scoreboard.bound));
        end
        if (clean_sent && !clean_done && counted - clean_start > env.scoreboard.bound && !clean_late) begin
          clean_late = 1;
          akg_report::fail($sformatf("%s: clean still busy %0d counted cycles after MAINT_CMD, bound %0d", name,
                                     counted - clean_start, env.scoreboard.bound));
        end
      end
    join_none
  endtask

  // Send single-beat 32-byte reads of the line, one AR per cycle with random IDs
  task read_agent(bit [39:0] addr);
    akg_axi_burst b;
    fork
      while (reading) begin
        while (env.axi.ar_queue.size() < 2) begin
          b = make(0, {addr[39:6], 6'd0} + 40'(32 * $urandom_range(1)), 0, 5, BURST_INCR, -1, 0);
          reads.push_back(b);
          send(b);
          reads_sent++;
        end
        idle(1);
      end
    join_none
  endtask

  // Clean a one-line range whose line is not cached and poll MAINT_STATUS until DONE
  task clean_range(bit [39:0] addr);
    bit [31:0] status;
    longint unsigned start;
    apb_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
    apb_write(AKG_SLC_MAINT_BASE_LO_OFFSET, addr[31:0]);
    apb_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(addr[39:32]));
    apb_write(AKG_SLC_MAINT_LINES_OFFSET, 1);
    apb_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0));
    start = env.sys.cb.cycle;
    clean_start = counted;
    clean_sent = 1;
    akg_report::info($sformatf("%s: clean of %010h written, %0d evicted lines still unsent", name, addr,
                               lines.size() - landed_count));
    do begin
      apb_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
    end while (!status[AKG_SLC_MAINT_STATUS_DONE_SHIFT] && !clean_late && reading);
    if (!status[AKG_SLC_MAINT_STATUS_DONE_SHIFT]) return;
    clean_done = 1;
    clean_counted = counted - clean_start;
    clean_wall = env.sys.cb.cycle - start;
    expect_true(!status[AKG_SLC_MAINT_STATUS_BUSY_SHIFT],
                $sformatf("%s: MAINT_STATUS %08h, DONE with BUSY still set", name, status));
    akg_report::info($sformatf("%s: clean done %0d cycles after MAINT_CMD, %0d counted", name, clean_wall,
                               clean_counted));
  endtask

  virtual task body();
    akg_axi_burst b;
    bit [31:0] status;
    int unsigned count;
    int unsigned set;
    int unsigned since_write;
    int unsigned written;
    bit with_clean;
    bit [39:0] clean_addr;
    bit [511:0] value;
    longint unsigned wall_limit;

    with_clean = env.ways == 16;
    count = with_clean ? 15 : 8;
    set = 37;
    env.mem.min_latency = 5;
    env.mem.max_latency = 40;
    watch_memory();

    // Let partition 0 allocate in group 0 only
    apb_write(AKG_SLC_GMASK_OFFSET(0), 1);

    // Hold WREADY low, AWREADY random
    env.mem.w_ready_pct = 0;
    env.mem.aw_ready_pct = 50;
    since_write = env.mem.writes.size();

    // Write whole lines, each evicting the one before it dirty
    for (int unsigned i = 0; i < count; i++) begin
      b = line_op(1, env.line_addr(64'h100 + i, set), -1, 0);
      note_write(b);
      run_one(b);
      expect_true(b.done && b.bresp == RESP_OKAY, $sformatf("%s: write of L%0d answered %0d", name, i, b.bresp));
      if (i + 1 < count) begin
        lines.push_back({b.addr[39:6], 6'd0});
        landed.push_back(0);
        landed_at.push_back(0);
      end
      idle(8);
    end
    akg_report::info($sformatf("%s: %0d lines written to set %0d, %0d evicted, %0d taken by memory", name, count, set,
                               lines.size(), env.mem.writes.size() - since_write));
    watch_progress(since_write);

    // Read the last evicted line at one AR per cycle
    reading = 1;
    read_agent(lines[$]);
    idle(60);

    // Let memory take writes and count from here
    env.mem.w_ready_pct = 100;
    rise_cycle = env.mem.vif.cycle;
    counting = 1;
    akg_report::info($sformatf("%s: WREADY raised with %0d reads sent", name, reads_sent));
    if (with_clean) begin
      idle(200);
      clean_addr = env.line_addr(64'h300, set + 1);
      clean_range(clean_addr);
    end

    // Keep reading until every line is in memory and the clean is done, or the bound has passed
    wall_limit = env.sys.cb.cycle + 40000;
    while (!((landed_count == lines.size() && (!with_clean || clean_done)) || late_reported ||
             (with_clean && clean_late) || env.sys.cb.cycle > wall_limit))
      idle(1);
    if (env.sys.cb.cycle > wall_limit)
      akg_report::fail($sformatf("%s: %0d lines unsent (%s) %0d cycles after WREADY rose", name,
                                 lines.size() - landed_count, unsent(), env.sys.cb.cycle - rise_cycle));
    reading = 0;
    akg_report::info($sformatf("%s: reads stopped after %0d sent, %0d of %0d lines in memory", name, reads_sent,
                               landed_count, lines.size()));
    env.drain();
    foreach (reads[i])
      if (!reads[i].done) akg_report::fail($sformatf("%s: read never completed: %s", name, reads[i].describe()));

    // Wait for lines that the reads held back
    for (int k = 0; k < 5000 && landed_count < lines.size(); k++) idle(1);
    expect_true(landed_count == lines.size(), $sformatf("%s: %0d lines (%s) still unsent 5000 cycles after the reads stopped",
                                                        name, lines.size() - landed_count, unsent()));

    // Wait for a late clean once the reads have stopped
    if (with_clean && !clean_done) begin
      for (int k = 0; k < 200 && !clean_done; k++) begin
        apb_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
        if (status[AKG_SLC_MAINT_STATUS_DONE_SHIFT]) begin
          clean_done = 1;
          clean_counted = counted - clean_start;
        end else idle(20);
      end
      expect_true(clean_done, $sformatf("%s: clean still busy after the reads stopped", name));
    end

    // Check that every evicted line went to memory once, whole, unpoisoned and with its data
    foreach (lines[i]) begin
      written = 0;
      for (int unsigned k = since_write; k < env.mem.writes.size(); k++) begin
        if (env.mem.writes[k].line != lines[i][39:6]) continue;
        written++;
        expect_true(env.mem.writes[k].strb == '1, $sformatf("%s: L%0d written with strobes %016h", name, i,
                                                             env.mem.writes[k].strb));
      end
      expect_true(written == 1, $sformatf("%s: L%0d written to memory %0d times, expected once", name, i, written));
      expect_true(!(env.mem.poison.exists(lines[i][39:6]) && env.mem.poison[lines[i][39:6]]),
                  $sformatf("%s: L%0d poisoned in memory", name, i));
      value = env.mem.peek(lines[i][39:6]);
      for (int k = 0; k < 64; k++) begin
        if (value[k*8+:8] == expected_byte(lines[i] + 40'(k))) continue;
        akg_report::fail($sformatf("%s: L%0d byte %0d in memory %02h, expected %02h", name, i, k, value[k*8+:8],
                                   expected_byte(lines[i] + 40'(k))));
        break;
      end
      if (landed[i] && landed_at[i] <= env.scoreboard.bound) akg_report::pass();
    end

    // Read every line back
    for (int unsigned i = 0; i < count; i++) check_line(env.line_addr(64'h100 + i, set), name);
    apb_write(AKG_SLC_GMASK_OFFSET(0), (1 << (env.ways / 4)) - 1);
    akg_report::info($sformatf("%s: %0d reads of L%0d, last line in memory at %0d counted cycles, bound %0d%s", name,
                               reads_sent, lines.size() - 1, max_landed(), env.scoreboard.bound,
                               with_clean ? $sformatf(", clean done at %0d counted cycles", clean_counted) : ""));
  endtask

  function longint unsigned max_landed();
    max_landed = 0;
    foreach (landed_at[i]) if (landed[i] && landed_at[i] > max_landed) max_landed = landed_at[i];
  endfunction
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_wbuf_starve_test(string name, akg_env env);
  akg_test_wbuf_forward_starve wbuf_forward_starve;
  case (name)
    "wbuf_forward_starve": begin wbuf_forward_starve = new(env); return wbuf_forward_starve; end
    default: return null;
  endcase
endfunction
