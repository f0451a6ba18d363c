// Register and partition tests

class akg_test_registers extends akg_directed_test;
  bit [31:0] groups;

  function new(akg_env env);
    super.new(env);
    name = "registers";
  endfunction

  // Leave the walk running, because the port must serve transfers during it
  virtual task start_up();
    env.reset();
  endtask

  function bit mapped(bit [11:0] addr);
    int unsigned word;
    word = addr >> 2;
    if (word <= AKG_SLC_STATUS_OFFSET >> 2) return 1;
    return word >= AKG_SLC_GMASK_OFFSET(0) >> 2 && word < AKG_SLC_GMASK_OFFSET(env.parts) >> 2;
  endfunction

  function bit [31:0] reset_value(bit [11:0] addr);
    case (addr & 12'hFFC)
      AKG_SLC_ID_OFFSET: return AKG_SLC_ID_VALUE;
      AKG_SLC_VERSION_OFFSET: return 32'h0000_0001;
      AKG_SLC_BUILD0_OFFSET: return env.ways == 16 ? 32'h0004_0B10 : 32'h0002_0A08;
      AKG_SLC_BUILD1_OFFSET: return env.ways == 16 ? 32'h0000_1020 : 32'h0000_0810;
      AKG_SLC_STATUS_OFFSET: return 32'h0;
      default: return groups;
    endcase
  endfunction

  task expect_read(bit [11:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    bit slverr;
    env.apb.read(addr, data, slverr);
    expect_true(!slverr && data == value,
                $sformatf("registers: %s read %03h gave %08h%s, expected %08h", what, addr, data,
                          slverr ? " with PSLVERR" : "", value));
  endtask

  task expect_write(bit [11:0] addr, bit [31:0] value, bit [3:0] strb, string what);
    bit slverr;
    env.apb.write(addr, value, slverr, strb);
    expect_true(!slverr, $sformatf("registers: %s write %03h answered PSLVERR", what, addr));
  endtask

  // Read every mapped register and compare with what it should hold
  task check_map(bit [31:0] masks[], bit init_done, string what);
    expect_read(AKG_SLC_ID_OFFSET, AKG_SLC_ID_VALUE, what);
    expect_read(AKG_SLC_VERSION_OFFSET, reset_value(AKG_SLC_VERSION_OFFSET), what);
    expect_read(AKG_SLC_BUILD0_OFFSET, reset_value(AKG_SLC_BUILD0_OFFSET), what);
    expect_read(AKG_SLC_BUILD1_OFFSET, reset_value(AKG_SLC_BUILD1_OFFSET), what);
    if (init_done) expect_read(AKG_SLC_STATUS_OFFSET, AKG_SLC_STATUS_INIT_DONE_MASK, what);
    for (int p = 0; p < env.parts; p++) expect_read(AKG_SLC_GMASK_OFFSET(p), masks[p], what);
  endtask

  virtual task body();
    bit [31:0] data;
    bit [31:0] masks[];
    bit slverr;
    bit [11:0] addr;
    int unsigned unmapped;
    longint unsigned ready_cycle;
    groups = (32'd1 << (env.ways / 4)) - 1;
    masks = new[env.parts];
    foreach (masks[p]) masks[p] = groups;

    // Read STATUS in the first cycle after reset, while the walk runs
    apb_first_access(0, AKG_SLC_STATUS_OFFSET, 0, data, slverr);
    expect_true(!slverr && data == 0, $sformatf("registers: STATUS read %08h right after reset", data));

    // Reset values, read during the walk
    check_map(masks, 0, "reset value");
    expect_true((reset_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_WAYS_MASK) >> AKG_SLC_BUILD0_WAYS_SHIFT == env.ways &&
                (reset_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_PARTS_MASK) >> AKG_SLC_BUILD0_PARTS_SHIFT == env.parts &&
                1 << ((reset_value(AKG_SLC_BUILD0_OFFSET) & AKG_SLC_BUILD0_SET_BITS_MASK) >> AKG_SLC_BUILD0_SET_BITS_SHIFT) == env.sets &&
                (reset_value(AKG_SLC_BUILD1_OFFSET) & AKG_SLC_BUILD1_MSHRS_MASK) >> AKG_SLC_BUILD1_MSHRS_SHIFT == env.mshrs &&
                (reset_value(AKG_SLC_BUILD1_OFFSET) & AKG_SLC_BUILD1_WBUFS_MASK) >> AKG_SLC_BUILD1_WBUFS_SHIFT == env.wbufs,
                "registers: BUILD0 or BUILD1 of the Registers chapter disagrees with the build");
    akg_report::info($sformatf("registers: reset values checked %0d cycles after release",
                               env.apb.done_cycle - env.release_cycle));

    // Writes to read-only registers are ignored without an error
    expect_write(AKG_SLC_ID_OFFSET, ~AKG_SLC_ID_VALUE, 4'hF, "read-only");
    expect_write(AKG_SLC_VERSION_OFFSET, 32'hFFFF_FFFF, 4'hF, "read-only");
    expect_write(AKG_SLC_BUILD0_OFFSET, 32'h0, 4'hF, "read-only");
    expect_write(AKG_SLC_BUILD1_OFFSET, 32'hFFFF_FFFF, 4'hF, "read-only");
    expect_write(AKG_SLC_STATUS_OFFSET, 32'hFFFF_FFFF, 4'hF, "read-only");
    check_map(masks, 0, "read-only after writes");
    expect_read(AKG_SLC_STATUS_OFFSET, 32'h0, "read-only after writes");

    // Group masks keep only their group bits, one partition at a time
    for (int p = 0; p < env.parts; p++) begin
      bit [31:0] values[$];
      values = '{32'h0, 32'hFFFF_FFFF, 32'h5A5A_5A5A, 32'hFFFF_FFF0};
      for (int g = 0; g < env.ways / 4; g++) values.push_back(32'd1 << g);
      foreach (values[v]) begin
        expect_write(AKG_SLC_GMASK_OFFSET(p), values[v], 4'hF, "GMASK");
        masks[p] = values[v] & groups;
        check_map(masks, 0, $sformatf("GMASK%0d after writing %08h", p, values[v]));
      end
    end
    akg_report::info("registers: group masks checked");

    // PSTRB lane 0 carries the mask, and a write without it changes nothing
    for (int p = 0; p < env.parts; p++) begin
      expect_write(AKG_SLC_GMASK_OFFSET(p), 32'h0, 4'hF, "PSTRB");
      expect_write(AKG_SLC_GMASK_OFFSET(p), 32'hFFFF_FFFF, 4'b1110, "PSTRB");
      masks[p] = 0;
      check_map(masks, 0, "PSTRB without lane 0");
      expect_write(AKG_SLC_GMASK_OFFSET(p), 32'hFFFF_FF01, 4'b0000, "PSTRB");
      check_map(masks, 0, "PSTRB of zero");
      expect_write(AKG_SLC_GMASK_OFFSET(p), 32'h0000_00FF, 4'b0001, "PSTRB");
      masks[p] = groups;
      check_map(masks, 0, "PSTRB lane 0 only");
      expect_write(AKG_SLC_GMASK_OFFSET(p), 32'h0000_0001, 4'b1001, "PSTRB");
      masks[p] = 1;
      check_map(masks, 0, "PSTRB lanes 0 and 3");
    end
    akg_report::info("registers: PSTRB checked");

    // The two low address bits are ignored
    for (int k = 1; k < 4; k++) begin
      expect_read(AKG_SLC_ID_OFFSET + 12'(k), AKG_SLC_ID_VALUE, "unaligned");
      expect_read(AKG_SLC_BUILD0_OFFSET + 12'(k), reset_value(AKG_SLC_BUILD0_OFFSET), "unaligned");
      expect_write(AKG_SLC_GMASK_OFFSET(0) + 12'(k), 32'(k) & groups, 4'hF, "unaligned");
      masks[0] = 32'(k) & groups;
      check_map(masks, 0, "unaligned GMASK0 write");
    end

    // Every unmapped word answers PSLVERR, reads zero and writes nothing
    unmapped = 0;
    for (int word = 0; word < 1024; word++) begin
      addr = 12'(word * 4);
      if (mapped(addr)) continue;
      env.apb.read(addr + 12'(word % 4), data, slverr);
      expect_true(slverr && data == 0, $sformatf("registers: unmapped read %03h gave %08h, PSLVERR %0d", addr, data, slverr));
      env.apb.write(addr, 32'hFFFF_FFFF, slverr);
      expect_true(slverr, $sformatf("registers: unmapped write %03h answered without PSLVERR", addr));
      unmapped++;
    end
    check_map(masks, 0, "after unmapped writes");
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
    check_map(masks, 1, "after the walk");
    akg_report::info($sformatf("registers: INIT_DONE read set %0d cycles after release", ready_cycle - env.release_cycle));

    // Restore the reset masks and show the port still serves traffic
    for (int p = 0; p < env.parts; p++) expect_write(AKG_SLC_GMASK_OFFSET(p), groups, 4'h1, "restore");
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
    default: return null;
  endcase
endfunction
