// Short resets and write-back order

class akg_short_reset_test extends akg_test;
  function new(akg_env env);
    super.new(env);
  endfunction

  // Hold rst_n low at exactly the given number of edges and drop everything in flight
  // The release edge follows the last low edge, and the driver may present requests from it.
  task short_reset(int unsigned cycles);
    longint unsigned now;
    @(env.sys.cb);
    now = env.sys.cb.cycle;
    env.axi.hold = 1;
    env.sys.cb.rst_n <= 0;
    env.s_vif.drv_cb.arvalid <= 0;
    env.s_vif.drv_cb.awvalid <= 0;
    env.s_vif.drv_cb.wvalid <= 0;

    // Forget the open requests once an edge has seen rst_n low
    @(env.sys.cb);
    env.axi.flush();
    env.monitor.flush();
    repeat (cycles - 1) @(env.sys.cb);
    env.scoreboard.resync();

    // Release at the next edge
    env.release_cycle = now + cycles + 1;
    env.axi.start_cycle = env.release_cycle - 1;
    env.axi.hold = 0;
    env.sys.cb.rst_n <= 1;
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] data, string what);
    bit slverr;
    env.apb.write(addr, data, slverr);
    if (slverr) akg_report::fail($sformatf("%s: %s write of %03h answered PSLVERR", name, what, addr));
    else akg_report::pass();
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    if (slverr) akg_report::fail($sformatf("%s: read of %03h answered PSLVERR", name, addr));
  endtask

  // Write the range registers and MAINT_CMD
  task start_command(int unsigned op, bit [39:0] base, int unsigned lines);
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, base[31:0] & AKG_SLC_MAINT_BASE_LO_ADDR_MASK, "MAINT_BASE_LO");
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(base[39:32]), "MAINT_BASE_HI");
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, lines, "MAINT_LINES");
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(op, AKG_SLC_MAINT_SCOPE_RANGE, 0), "MAINT_CMD");
  endtask

  // Poll MAINT_STATUS until BUSY falls
  task wait_command(int unsigned limit);
    bit [31:0] status;
    int unsigned polls;
    do begin
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, status);
      polls++;
    end while ((status & AKG_SLC_MAINT_STATUS_BUSY_MASK) != 0 && polls < limit);
    if ((status & AKG_SLC_MAINT_STATUS_BUSY_MASK) != 0)
      akg_report::fail($sformatf("%s: maintenance command still busy after %0d polls", name, limit));
    else akg_report::pass();
  endtask

  // Write and read back a few lines, which must all complete after a reset
  task check_traffic(longint unsigned tag);
    akg_axi_burst ops[$];
    for (int i = 0; i < 8; i++) begin
      ops.push_back(line_op(1, env.line_addr(tag, 3 * i + 1)));
      ops.push_back(line_op(0, env.line_addr(tag, 3 * i + 1)));
      ops.push_back(line_op(0, env.line_addr(tag + 1, 3 * i + 2)));
    end
    foreach (ops[i]) send(ops[i]);
    foreach (ops[i]) env.axi.wait_done(ops[i], 50000);
  endtask
endclass

// Read misses open while memory holds every read, then rst_n low at one or two edges
class akg_test_reset_misses_open extends akg_short_reset_test;
  function new(akg_env env);
    super.new(env);
    name = "reset_misses_open";
  endfunction

  virtual task body();
    int unsigned misses;
    int unsigned length;
    int unsigned fetched;
    for (int round = 0; round < 6; round++) begin
      length = round % 3 == 2 ? 1 : 2;
      misses = $urandom_range(env.mshrs, env.mshrs / 2);
      fetched = env.mem.fetches.size();
      env.mem.hold_reads = 1;
      for (int i = 0; i < misses; i++) send(line_op(0, env.line_addr(20 + round, 5 * i + round)));

      // Reset once every miss has its fetch at memory
      for (int waited = 0; waited < 2000 && env.mem.fetches.size() - fetched < misses; waited++) idle(1);
      idle($urandom_range(6));
      akg_report::info($sformatf("%s: round %0d, %0d fetches held, rst_n low at %0d edges", name, round,
                                 env.mem.fetches.size() - fetched, length));
      short_reset(length);
      env.mem.hold_reads = 0;
      env.wait_ready();
      check_traffic(40 + 2 * round);
    end
  endtask
endclass

// A maintenance command, then rst_n low at one or two edges a few cycles later
class akg_test_reset_maint_short extends akg_short_reset_test;
  function new(akg_env env);
    super.new(env);
    name = "reset_maint_short";
  endfunction

  virtual task body();
    int unsigned op;
    int unsigned length;
    int unsigned delay;
    bit walk_done;
    walk_done = 1;
    for (int round = 0; round < 24; round++) begin
      op = round % 2 == 0 ? AKG_SLC_MAINT_OP_NONE : AKG_SLC_MAINT_OP_CLEAN;
      length = 1 + (round / 2) % 2;
      delay = $urandom_range(8);

      // Every fourth pair of rounds runs its command after the walk, with dirty lines to clean
      if ((round / 2) % 4 == 3) begin
        if (!walk_done) env.wait_ready();
        for (int i = 0; i < 16; i++) run_one(line_op(1, env.line_addr(60 + round, i)));
      end
      if (op == AKG_SLC_MAINT_OP_NONE) reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(op, 0, 0), "MAINT_CMD");
      else start_command(op, env.line_addr(60 + round, 0), 16);
      idle(delay);
      akg_report::info($sformatf("%s: round %0d, op %0d, rst_n low at %0d edges %0d cycles after MAINT_CMD%s", name,
                                 round, op, length, delay, (round / 2) % 4 == 3 ? " after the walk" : ""));
      short_reset(length);
      walk_done = 0;
    end

    // A full command and traffic after the last reset
    env.wait_ready();
    for (int i = 0; i < 16; i++) run_one(line_op(1, env.line_addr(90, i)));
    start_command(AKG_SLC_MAINT_OP_CLEAN, env.line_addr(90, 0), 16);
    wait_command(2000);
    check_traffic(92);
  endtask
endclass

// Pending interrupts that are enabled, and rst_n low at one to three edges among traffic
class akg_test_reset_irq_short extends akg_short_reset_test;
  function new(akg_env env);
    super.new(env);
    name = "reset_irq_short";
  endfunction

  virtual task body();
    akg_axi_burst bad;
    int unsigned length;
    bit [31:0] status;
    for (int round = 0; round < 8; round++) begin
      length = 1 + round % 3;
      reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_ALL_MASK, "IRQ_ENABLE");

      // Raise MAINT_DONE and the error cause
      start_command(AKG_SLC_MAINT_OP_CLEAN, env.line_addr(70 + round, 0), 4);
      wait_command(2000);
      bad = malformed(0, BAD_BURST_RSVD, env.line_addr(70 + round, 9));
      run_one(bad);
      reg_read(AKG_SLC_IRQ_STATUS_OFFSET, status);
      if (status[1:0] != 2'b11 || env.apb_monitor.vif.irq !== 1'b1)
        akg_report::fail($sformatf("%s: IRQ_STATUS %08h and irq %b before the reset, expected MAINT_DONE and ERROR set",
                                   name, status, env.apb_monitor.vif.irq));
      else akg_report::pass();

      // Misses, writes and hits in flight when the reset comes
      for (int i = 0; i < 3 * env.mshrs; i++)
        send(random_burst($urandom_range(1), env.line_addr(100 + round, 7 * (i % 12)), 24, 4));
      idle($urandom_range(150, 20));
      akg_report::info($sformatf("%s: round %0d, %0d requests open, rst_n low at %0d edges", name, round,
                                 env.scoreboard.outstanding(), length));
      short_reset(length);
      env.wait_ready();
      if (env.apb_monitor.vif.irq !== 1'b0) akg_report::fail($sformatf("%s: irq high after the reset", name));
      else akg_report::pass();
    end
    check_traffic(120);
  endtask
endclass

// Dirty evictions at issue rate into a few sets, with memory answering B late and out of order
class akg_test_wback_aw_order extends akg_test;
  function new(akg_env env);
    super.new(env);
    name = "wback_aw_order";
  endfunction

  virtual task body();
    int unsigned sets;
    int unsigned rounds;
    longint unsigned tag;
    akg_axi_burst reads[$];
    sets = $urandom_range(7, 2);
    rounds = 40;
    env.mem.b_min_latency = 1;
    akg_report::info($sformatf("%s: %0d rounds in %0d sets, B after 1 to 300 cycles", name, rounds, sets));

    // Fill the sets with dirty lines, then evict them with read misses one per cycle while the
    // next round's writes go in beside the reads
    tag = 1;
    for (int round = 0; round < rounds; round++) begin
      // Draw the top of the B latency and the AWREADY rate for the round
      env.mem.b_max_latency = $urandom_range(300, 1);
      env.mem.aw_ready_pct = $urandom_range(20, 3);
      for (int way = 0; way < env.ways; way++)
        for (int set = 0; set < sets; set++) send(line_op(1, env.line_addr(tag + way, set)));
      env.axi.wait_idle(200000);
      for (int way = 0; way < env.ways; way++)
        for (int set = 0; set < sets; set++) send(line_op(0, env.line_addr(tag + env.ways + way, set)));
      tag += 2 * env.ways;
      if (round % 10 == 9)
        akg_report::info($sformatf("%s: %0d rounds sent, %0d lines written back", name, round + 1, env.mem.writes_done));
    end
    env.drain();

    // Read back the lines written in the last two rounds, which memory now holds
    for (longint unsigned t = tag - 4 * env.ways; t < tag; t++)
      if ((t - 1) % (2 * env.ways) < env.ways)
        for (int set = 0; set < sets; set++) reads.push_back(line_op(0, env.line_addr(t, set)));
    foreach (reads[i]) send(reads[i]);
    foreach (reads[i]) env.axi.wait_done(reads[i], 200000);
    akg_report::info($sformatf("%s: %0d lines written back, %0d read back", name, env.mem.writes_done, reads.size()));
  endtask
endclass

// Register accesses whose setup phase is sampled at the release edge of a reset of one to three edges
class akg_test_reset_apb_first extends akg_short_reset_test;
  function new(akg_env env);
    super.new(env);
    name = "reset_apb_first";
  endfunction

  // Hold rst_n low at the given number of edges and present one APB transfer at the release edge
  // The transfer is driven here rather than by the APB driver, which starts its setup phase one
  // edge after it is called.
  task reset_with_transfer(int unsigned cycles, bit write, bit [11:0] addr, bit [31:0] wdata,
                           output bit [31:0] rdata, output bit slverr);
    virtual akg_apb_if vif;
    longint unsigned now;
    vif = env.apb.vif;
    @(env.sys.cb);
    now = env.sys.cb.cycle;
    env.axi.hold = 1;
    env.sys.cb.rst_n <= 0;
    env.s_vif.drv_cb.arvalid <= 0;
    env.s_vif.drv_cb.awvalid <= 0;
    env.s_vif.drv_cb.wvalid <= 0;
    @(env.sys.cb);
    env.axi.flush();
    env.monitor.flush();
    repeat (cycles - 1) @(env.sys.cb);
    env.scoreboard.resync();

    // Release at the next edge, which also samples the setup phase
    env.release_cycle = now + cycles + 1;
    env.axi.start_cycle = env.release_cycle - 1;
    env.axi.hold = 0;
    env.sys.cb.rst_n <= 1;
    vif.drv_cb.paddr <= addr;
    vif.drv_cb.pwrite <= write;
    vif.drv_cb.pwdata <= wdata;
    vif.drv_cb.pstrb <= write ? 4'hf : 4'h0;
    vif.drv_cb.pprot <= 0;
    vif.drv_cb.psel <= 1;
    vif.drv_cb.penable <= 0;
    @(vif.drv_cb);
    vif.drv_cb.penable <= 1;
    @(vif.drv_cb);
    if (!vif.drv_cb.pready)
      akg_report::fail($sformatf("%s: no PREADY in the access phase of %03h after rst_n low at %0d edges", name,
                                 addr, cycles));
    else akg_report::pass();
    rdata = vif.drv_cb.prdata;
    slverr = vif.drv_cb.pslverr;
    vif.drv_cb.psel <= 0;
    vif.drv_cb.penable <= 0;
  endtask

  virtual task body();
    int unsigned length;
    bit [31:0] all_groups;
    bit [31:0] value;
    bit slverr;
    all_groups = (32'd1 << (env.ways / 4)) - 1;
    for (int round = 0; round < 12; round++) begin
      length = 1 + round % 3;

      // Leave values other than the reset values in the registers and a command running
      reg_write(AKG_SLC_GMASK_OFFSET(0), 32'h1, "GMASK0");
      reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 32'h5, "IRQ_ENABLE");
      reg_write(AKG_SLC_SCRUB_CTRL_OFFSET, 32'h0000_2500, "SCRUB_CTRL");
      start_command(AKG_SLC_MAINT_OP_CLEAN, env.line_addr(200 + round, 0), 4096);
      reg_write(AKG_SLC_MAINT_LINES_OFFSET, 32'h77, "MAINT_LINES");
      idle($urandom_range(40, 5));
      akg_report::info($sformatf("%s: round %0d, rst_n low at %0d edges", name, round, length));

      // Take one transfer at the release edge: a read that must return a reset value, or a
      // command that must be taken because the reset ended the running one
      case (round % 4)
        0: begin
          reset_with_transfer(length, 0, AKG_SLC_GMASK_OFFSET(0), 0, value, slverr);
          expect_value("GMASK0", value, all_groups, length);
        end
        1: begin
          reset_with_transfer(length, 0, AKG_SLC_MAINT_LINES_OFFSET, 0, value, slverr);
          expect_value("MAINT_LINES", value, 0, length);
        end
        2: begin
          reset_with_transfer(length, 0, AKG_SLC_SCRUB_CTRL_OFFSET, 0, value, slverr);
          expect_value("SCRUB_CTRL", value, AKG_SLC_SCRUB_CTRL_RESET, length);
        end
        default: begin
          reset_with_transfer(length, 1, AKG_SLC_MAINT_CMD_OFFSET,
                              AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_RANGE, 0), value,
                              slverr);
          if (slverr)
            akg_report::fail($sformatf("%s: MAINT_CMD written at the release edge after rst_n low at %0d edges answered PSLVERR",
                                       name, length));
          else akg_report::pass();
        end
      endcase
      if (slverr && round % 4 != 3) akg_report::fail($sformatf("%s: read answered PSLVERR", name));
      reg_read(AKG_SLC_MAINT_STATUS_OFFSET, value);
      expect_value("MAINT_STATUS", value & AKG_SLC_MAINT_STATUS_BUSY_MASK, round % 4 == 3 ? 1 : 0, length);
      env.wait_ready();
      wait_command(2000);
    end
    check_traffic(140);
  endtask

  function void expect_value(string what, bit [31:0] value, bit [31:0] expected, int unsigned length);
    if (value != expected)
      akg_report::fail($sformatf("%s: %s read %08h after rst_n low at %0d edges, expected %08h", name, what, value,
                                 length, expected));
    else akg_report::pass();
  endfunction
endclass

function automatic akg_test akg_create_legal_reset_test(string name, akg_env env);
  akg_test_reset_apb_first reset_apb_first;
  akg_test_reset_misses_open reset_misses_open;
  akg_test_reset_maint_short reset_maint_short;
  akg_test_reset_irq_short reset_irq_short;
  akg_test_wback_aw_order wback_aw_order;
  case (name)
    "reset_misses_open": begin reset_misses_open = new(env); return reset_misses_open; end
    "reset_maint_short": begin reset_maint_short = new(env); return reset_maint_short; end
    "reset_irq_short": begin reset_irq_short = new(env); return reset_irq_short; end
    "wback_aw_order": begin wback_aw_order = new(env); return wback_aw_order; end
    "reset_apb_first": begin reset_apb_first = new(env); return reset_apb_first; end
    default: return null;
  endcase
endfunction
