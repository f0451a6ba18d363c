// Register and partition tests

`include "maint/akg_maint_base.svh"
`include "maint/akg_maint_tests.svh"

class akg_test_registers extends akg_maint_test;
  bit [31:0] groups;

  function new(akg_env env);
    super.new(env);
    name = "registers";
  endfunction

  // Leave the walk running, because the port must serve transfers during it
  virtual task start_up();
    env.reset();
    regs.reset();
    cache.reset();
  endtask

  // Read every mapped register and compare with the model. STATUS is left out near the end of
  // the walk, where either value is right.
  task check_map(string what);
    foreach (regs.regs[i]) begin
      if (regs.regs[i].offset == AKG_SLC_STATUS_OFFSET && !walk_known()) continue;
      reg_check(regs.regs[i].offset, what);
    end
  endtask

  function bit walk_known();
    if (regs.read_value(AKG_SLC_STATUS_OFFSET) != 0) return 1;
    return env.sys.cb.cycle + 16 < env.release_cycle + env.init_walk;
  endfunction

  // Writes to read-only, write-one-to-clear, clearing and write-only registers that hold nothing
  task write_quiet_registers(string what);
    foreach (regs.regs[i]) begin
      case (regs.regs[i].access)
        REG_CONST, REG_RO, REG_W1C, REG_CLEAR, REG_WO: begin
          reg_write(regs.regs[i].offset, 32'hFFFF_FFFF, what);
          reg_write(regs.regs[i].offset, 32'h0, what);
        end
        default: ;
      endcase
    end
  endtask

  // Read-write registers keep exactly their bits, lane by lane
  task write_rw_registers();
    bit [31:0] values[$];
    values = '{32'hFFFF_FFFF, 32'h5A5A_5A5A, 32'hA5A5_A5A5, 32'h0000_0001, 32'h8000_0040, 32'h0};
    foreach (regs.regs[i]) begin
      if (regs.regs[i].access != REG_RW) continue;
      foreach (values[v]) begin
        reg_write(regs.regs[i].offset, values[v], "RW");
        check_map($sformatf("%s after writing %08h", regs.regs[i].name, values[v]));
      end
      for (int lane = 0; lane < 4; lane++) begin
        reg_write(regs.regs[i].offset, 32'hFFFF_FFFF, "PSTRB", 4'(1 << lane));
        reg_check(regs.regs[i].offset, $sformatf("PSTRB lane %0d", lane));
      end
      reg_write(regs.regs[i].offset, 32'h0, "PSTRB", 4'b0000);
      reg_check(regs.regs[i].offset, "PSTRB of zero");
      reg_write(regs.regs[i].offset, regs.regs[i].reset_value, "restore");
    end
    check_map("after the read-write registers");
  endtask

  // An error class's count in its ERR_COUNT word
  function bit [31:0] error_counts(int unsigned class_, int unsigned count);
    return 32'(count) << AKG_SLC_ERR_COUNT_SHIFT_OF_CLASS(class_);
  endfunction

  // ERR_STATUS capture, overflow and clearing, ERR_COUNT clearing and IRQ_STATUS.ERROR
  task check_error_log();
    akg_axi_burst first;
    akg_axi_burst second;
    bit [11:0] count_word;
    count_word = AKG_SLC_ERR_COUNT_OFFSET_OF_CLASS(AKG_SLC_ERR_MALFORMED);
    first = malformed(0, BAD_BURST_RSVD, 40'h9A_1234_5000);
    run_one(first);
    idle(4);
    regs.set(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_MALFORMED);
    regs.set(AKG_SLC_ERR_ADDR_LO_OFFSET, first.addr[31:0]);
    regs.set(AKG_SLC_ERR_ADDR_HI_OFFSET, 32'(first.addr[39:32]));
    regs.set(count_word, error_counts(AKG_SLC_ERR_MALFORMED, 1));
    regs.set(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_ERROR_MASK);
    check_map("one malformed read");
    check_irq("ERROR pending, not enabled");

    // A second error only sets OVERFLOW and counts
    second = malformed(1, BAD_OVERSIZE, 40'h00_5678_9000);
    run_one(second);
    idle(4);
    regs.set(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_STATUS_OVERFLOW_MASK |
                                       AKG_SLC_ERR_MALFORMED);
    regs.set(count_word, error_counts(AKG_SLC_ERR_MALFORMED, 2));
    check_map("two malformed requests");

    // OVERFLOW alone does not clear, VALID needs lane 1, and clearing VALID clears the capture
    reg_write(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_OVERFLOW_MASK, "W1C of OVERFLOW alone");
    regs.set(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_STATUS_OVERFLOW_MASK |
                                       AKG_SLC_ERR_MALFORMED);
    reg_check(AKG_SLC_ERR_STATUS_OFFSET, "W1C of OVERFLOW alone");
    reg_write(AKG_SLC_ERR_STATUS_OFFSET, 32'hFFFF_FFFF, "W1C without lane 1", 4'b1101);
    reg_check(AKG_SLC_ERR_STATUS_OFFSET, "W1C without lane 1");
    reg_write(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK, "W1C of VALID", 4'b0010);
    regs.set(AKG_SLC_ERR_STATUS_OFFSET, 0);
    regs.set(AKG_SLC_ERR_ADDR_LO_OFFSET, 0);
    regs.set(AKG_SLC_ERR_ADDR_HI_OFFSET, 0);
    check_map("after clearing VALID");

    // The next error is captured in full
    second = malformed(1, BAD_OVERSIZE, 40'h00_0BCD_E000);
    run_one(second);
    idle(4);
    regs.set(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_MALFORMED);
    regs.set(AKG_SLC_ERR_ADDR_LO_OFFSET, second.addr[31:0]);
    regs.set(AKG_SLC_ERR_ADDR_HI_OFFSET, 32'(second.addr[39:32]));
    regs.set(count_word, error_counts(AKG_SLC_ERR_MALFORMED, 3));
    check_map("capture after clearing");

    // Counts clear on any write, ERROR raises irq while enabled and clears by W1C
    reg_write(count_word, 32'hFFFF_FFFF, "clear the counts", 4'b0000);
    check_map("counts after a write");
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, AKG_SLC_IRQ_ERROR_MASK, "enable ERROR");
    check_irq("ERROR enabled");
    expect_true(env.apb_monitor.vif.irq === 1'b1, "registers: irq low with ERROR pending and enabled");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_ERROR_MASK, "W1C without lane 0", 4'b1110);
    check_map("IRQ_STATUS W1C without lane 0");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_ALL_MASK, "W1C of ERROR");
    check_map("IRQ_STATUS after W1C");
    check_irq("ERROR cleared");
    reg_write(AKG_SLC_IRQ_ENABLE_OFFSET, 0, "disable");
    reg_write(AKG_SLC_ERR_STATUS_OFFSET, AKG_SLC_ERR_STATUS_VALID_MASK, "clear the log");
    reg_write(count_word, 0, "clear the counts");
    check_map("after the error log");
    akg_report::info("registers: error log checked");
  endtask

  // MAINT_STATUS.DONE and IRQ_STATUS.MAINT_DONE clear only by W1C in lane 0, and a command reads back
  task check_maintenance_registers();
    bit slverr;
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_NONE, AKG_SLC_MAINT_SCOPE_PART, 0), "OP 0");
    idle(10);
    regs.maint_busy = 0;
    regs.set(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK);
    regs.set(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK);
    check_map("after an empty command");
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "W1C without lane 0", 4'b1110);
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, 32'hFFFF_FFFD, "W1C of other bits");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, 32'hFFFF_FFFD, "W1C of other bits");
    check_map("W1C that must not clear DONE or MAINT_DONE");
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "W1C of DONE");
    reg_write(AKG_SLC_IRQ_STATUS_OFFSET, AKG_SLC_IRQ_MAINT_DONE_MASK, "W1C of MAINT_DONE");
    check_map("after W1C of DONE and MAINT_DONE");

    // Refused commands leave MAINT_CMD as it was
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, 3, 0), "reserved scope");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 32'(env.sets) | (32'(env.ways - 1) << 16), "set out of range");
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_SETWAY, 0),
              "set out of range");
    if (env.parts < 4)
      reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(AKG_SLC_MAINT_OP_CLEAN, AKG_SLC_MAINT_SCOPE_PART, 3),
                "partition out of range");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, 0, "restore");
    check_map("after refused commands");
    akg_report::info("registers: maintenance registers checked");
  endtask

  virtual task body();
    bit [31:0] data;
    bit slverr;
    bit [11:0] addr;
    int unsigned unmapped;
    longint unsigned ready_cycle;
    groups = (32'd1 << (env.ways / 4)) - 1;
    watch_memory();

    // Read STATUS in the first cycle after reset, while the walk runs
    apb_first_access(0, AKG_SLC_STATUS_OFFSET, 0, data, slverr);
    expect_true(!slverr && data == 0, $sformatf("registers: STATUS read %08h right after reset", data));

    // Reset values, read during the walk
    check_map("reset value");
    expect_true((regs.read_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_WAYS_MASK) >> AKG_SLC_BUILD0_WAYS_SHIFT == env.ways &&
                (regs.read_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_PARTS_MASK) >> AKG_SLC_BUILD0_PARTS_SHIFT == env.parts &&
                1 << ((regs.read_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_SET_BITS_MASK) >> AKG_SLC_BUILD0_SET_BITS_SHIFT) == env.sets &&
                (regs.read_value(AKG_SLC_BUILD1_OFFSET) & AKG_SLC_BUILD1_MSHRS_MASK) >> AKG_SLC_BUILD1_MSHRS_SHIFT == env.mshrs &&
                (regs.read_value(AKG_SLC_BUILD1_OFFSET) & AKG_SLC_BUILD1_WBUFS_MASK) >> AKG_SLC_BUILD1_WBUFS_SHIFT == env.wbufs,
                "registers: BUILD0 or BUILD1 of the Registers chapter disagrees with the build");
    check_irq("at reset");
    akg_report::info($sformatf("registers: %0d reset values checked %0d cycles after release", regs.regs.size(),
                               env.apb.done_cycle - env.release_cycle));

    // Registers that hold nothing yet ignore writes without an error
    write_quiet_registers("quiet");
    check_map("after writes to quiet registers");

    // Read-write registers keep their bits, lane by lane
    write_rw_registers();
    akg_report::info("registers: read-write registers checked");

    // The two low address bits are ignored
    for (int k = 1; k < 4; k++) begin
      reg_expect(AKG_SLC_ID_OFFSET + 12'(k), AKG_SLC_ID_VALUE, "unaligned");
      reg_check(AKG_SLC_BUILD0_OFFSET + 12'(k), "unaligned");
      reg_write(AKG_SLC_GMASK_OFFSET(0) + 12'(k), 32'(k), "unaligned");
      reg_write(AKG_SLC_MAINT_LINES_OFFSET + 12'(k), 32'(k * 'h1111), "unaligned");
      check_map("unaligned writes");
    end

    // Every unmapped word answers PSLVERR, reads zero and writes nothing
    unmapped = 0;
    for (int word = 0; word < 1024; word++) begin
      addr = 12'(word * 4);
      if (regs.mapped(addr)) continue;
      env.apb.read(addr + 12'(word % 4), data, slverr);
      expect_true(slverr && data == 0, $sformatf("registers: unmapped read %03h gave %08h, PSLVERR %0d", addr, data, slverr));
      reg_write(addr, 32'hFFFF_FFFF, "unmapped");
      unmapped++;
    end
    check_map("after unmapped writes");
    akg_report::info($sformatf("registers: %0d unmapped words checked", unmapped));

    // STATUS stays clear until the walk ends and is set once the ports take requests
    do begin
      env.apb.read(AKG_SLC_STATUS_OFFSET, data, slverr);
      if (env.apb.done_cycle < env.release_cycle + env.init_walk)
        expect_true(data == 0, $sformatf("registers: STATUS read %08h %0d cycles after release, inside the walk", data,
                                         env.apb.done_cycle - env.release_cycle));
    end while (data == 0 && env.apb.done_cycle < env.release_cycle + 4 * env.init_walk);
    ready_cycle = env.apb.done_cycle;
    env.wait_ready();
    regs.set(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK);
    check_map("after the walk");
    akg_report::info($sformatf("registers: INIT_DONE read set %0d cycles after release", ready_cycle - env.release_cycle));

    // Restore the reset masks, then the registers that need events
    for (int p = 0; p < env.parts; p++) set_mask(p, 4'(groups));
    check_maintenance_registers();
    check_error_log();

    // One miss and one hit count, and any write clears a counter
    run_single(line_of(1, 9), 0, 0);
    run_single(line_of(1, 9), 0, 0);
    check_counters("one miss and one hit");
    reg_write(AKG_SLC_CNT_HIT_OFFSET(0), 32'hFFFF_FFFF, "clear", 4'b0000);
    reg_write(AKG_SLC_CNT_MISS_OFFSET(0), 32'h0, "clear", 4'b1000);
    cache.clear_counts();
    check_counters("after clearing");

    // The port still serves traffic
    for (int i = 0; i < 4; i++) check_line(40'h00_1100_0000 + 40'(i * 64), "registers");
    akg_report::info("registers: done");
  endtask
endclass

class akg_test_partitions extends akg_directed_test;
  function new(akg_env env);
    super.new(env);
    name = "partitions";
  endfunction

  // Collect the strobes and bytes that a write leaves in one line
  function void line_bytes(akg_axi_burst b, bit [33:0] line, output bit [63:0] strb, output bit [511:0] data);
    int unsigned low;
    int unsigned high;
    bit [39:0] beat;
    strb = 0;
    data = 0;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      b.lanes(i, low, high);
      beat = b.beat_addr(i);
      if (beat[39:6] != line) continue;
      for (int unsigned k = low; k <= high; k++) begin
        if (!b.wstrb[i][k]) continue;
        strb[{beat[5], 5'(k)}] = 1;
        data[{beat[5], 5'(k)}*8+:8] = b.wdata[i][k*8+:8];
      end
    end
  endfunction

  // Find the write of the line that memory saw while the burst was open, and check its strobes
  function void check_write_through(akg_axi_burst b, bit [33:0] line, output bit [1:0] code);
    bit [63:0] strb;
    bit [511:0] data;
    akg_mem_event_t events[$];
    int unsigned found;
    line_bytes(b, line, strb, data);
    foreach (env.mem.writes[i]) events.push_back(env.mem.writes[i]);
    foreach (env.mem.write_errors[i]) events.push_back(env.mem.write_errors[i]);
    found = 0;
    code = RESP_OKAY;
    foreach (events[i]) begin
      if (events[i].line != line || events[i].cycle < b.addr_cycle || events[i].cycle > b.done_cycle) continue;
      found++;
      code = events[i].resp;
      expect_true(events[i].strb == strb,
                  $sformatf("partitions: write-through of line %09h carried strobes %016h, the writer's are %016h", line,
                            events[i].strb, strb));
      for (int k = 0; k < 64; k++) begin
        if (strb[k] && events[i].data[k*8+:8] != data[k*8+:8]) begin
          akg_report::fail($sformatf("partitions: write-through of line %09h byte %0d carried %02h, written %02h", line, k,
                                     events[i].data[k*8+:8], data[k*8+:8]));
          break;
        end
      end
    end
    expect_true(found == 1, $sformatf("partitions: %0d memory writes of line %09h for %s, expected one write-through",
                                      found, line, b.describe()));
  endfunction

  virtual task body();
    int unsigned empty;
    bit [31:0] groups;
    bit [31:0] data;
    bit slverr;
    bit [39:0] cached = 40'h00_1200_0000;
    bit [39:0] fresh = 40'h00_1300_0000;
    bit [39:0] through = 40'h00_1400_0000;
    bit [39:0] line;
    bit [1:0] code[16];
    bit [1:0] got;
    bit [1:0] highest;
    int unsigned earlier;
    akg_axi_burst b;
    empty = env.parts - 1;
    groups = (32'd1 << (env.ways / 4)) - 1;
    watch_memory();

    // Cache lines for partition 0
    for (int i = 0; i < 16; i++) begin
      b = line_op(1, cached + 40'(i * 64), -1, 0);
      note_write(b);
      send(b);
    end
    env.drain();

    // Take every group from the last partition
    env.apb.write(AKG_SLC_GMASK_OFFSET(empty), 32'h0, slverr);
    env.apb.read(AKG_SLC_GMASK_OFFSET(empty), data, slverr);
    expect_true(!slverr && data == 0, $sformatf("partitions: GMASK%0d reads %08h after clearing", empty, data));
    akg_report::info($sformatf("partitions: GMASK%0d cleared", empty));

    // Its read misses fetch every time, because nothing is allocated
    for (int i = 0; i < 8; i++) begin
      line = fresh + 40'(i * 64);
      earlier = fetches_of(line);
      run_one(line_op(0, line, -1, empty));
      run_one(line_op(0, line, -1, empty));
      expect_true(fetches_of(line) - earlier == 2,
                  $sformatf("partitions: two reads of %010h by partition %0d fetched %0d times", line, empty,
                            fetches_of(line) - earlier));
    end
    akg_report::info("partitions: read misses without allocation checked");

    // Its reads of lines that partition 0 holds still hit
    earlier = fetch_line.size();
    for (int i = 0; i < 16; i++) check_line(cached + 40'(i * 64), "partitions hit by the empty partition", empty);
    expect_true(fetch_line.size() == earlier,
                $sformatf("partitions: %0d fetches for reads of cached lines", fetch_line.size() - earlier));

    // Its write misses go through to memory with the writer's strobes and memory's code
    for (int i = 0; i < 16; i++) begin
      code[i] = i % 3 == 0 ? RESP_OKAY : (i % 3 == 1 ? RESP_SLVERR : RESP_DECERR);
      if (code[i] != RESP_OKAY) env.mem.b_error_line[(through >> 6) + i] = code[i];
    end
    for (int i = 0; i < 8; i++) begin
      b = make(1, through + 40'(i * 64 + $urandom_range(7) * 4), $urandom_range(1), 2, BURST_INCR, -1, empty);
      akg_fill_write(b, 60);
      b.wstrb[0][b.addr[4:0]] = 1;
      run_one(b);
      check_write_through(b, b.addr[39:6], got);
      expect_true(b.bresp == code[i] && got == code[i],
                  $sformatf("partitions: %s answered %0d, memory gave %0d", b.describe(), b.bresp, got));
    end

    // A write through two lines answers the higher code of the two
    for (int i = 8; i < 16; i += 2) begin
      b = make(1, through + 40'(i * 64 + 32), 1, 5, BURST_INCR, -1, empty);
      akg_fill_write(b, 80);
      b.wstrb[0][0] = 1;
      b.wstrb[1][0] = 1;
      run_one(b);
      check_write_through(b, b.addr[39:6], got);
      highest = got;
      check_write_through(b, b.addr[39:6] + 1, got);
      if (got > highest) highest = got;
      expect_true(b.bresp == highest && highest == (code[i] > code[i+1] ? code[i] : code[i+1]),
                  $sformatf("partitions: %s answered %0d, memory gave %0d and %0d", b.describe(), b.bresp, code[i],
                            code[i+1]));
    end
    env.mem.b_error_line.delete();
    akg_report::info("partitions: write-through strobes and responses checked");

    // Partition 0 still hits and allocates
    earlier = fetch_line.size();
    for (int i = 0; i < 16; i++) check_line(cached + 40'(i * 64), "partitions hit by partition 0");
    expect_true(fetch_line.size() == earlier,
                $sformatf("partitions: %0d fetches for partition 0 reads of cached lines", fetch_line.size() - earlier));
    line = fresh + 40'h1000;
    run_one(line_op(0, line, -1, 0));
    run_one(line_op(0, line, -1, 0));
    expect_true(fetches_of(line) == 1, $sformatf("partitions: partition 0 fetched %010h %0d times", line, fetches_of(line)));

    // Restore the mask, after which the partition allocates again
    env.apb.write(AKG_SLC_GMASK_OFFSET(empty), groups, slverr);
    env.apb.read(AKG_SLC_GMASK_OFFSET(empty), data, slverr);
    expect_true(!slverr && data == groups, $sformatf("partitions: GMASK%0d reads %08h after restoring", empty, data));
    line = fresh + 40'h2000;
    run_one(line_op(0, line, -1, empty));
    run_one(line_op(0, line, -1, empty));
    expect_true(fetches_of(line) == 1,
                $sformatf("partitions: partition %0d fetched %010h %0d times after its mask was restored", empty, line,
                          fetches_of(line)));
    akg_report::info("partitions: done");
  endtask
endclass

// Return the register or partition test of the given name, or null
function automatic akg_test akg_create_reg_test(string name, akg_env env);
  akg_test_registers registers;
  akg_test_partitions partitions;
  case (name)
    "registers": begin registers = new(env); return registers; end
    "partitions": begin partitions = new(env); return partitions; end
    default: return akg_create_maint_test(name, env);
  endcase
endfunction
