// Error log, failed-line table, retire and scrubber tests

// Register access and expectations of the error log
class akg_error_log_test extends akg_test_flip_buffers;
  localparam bit [11:0] IRQ_STATUS = 12'h014;
  localparam bit [11:0] ERR_STATUS = 12'h040;
  localparam bit [11:0] ERR_ADDR_LO = 12'h044;
  localparam bit [11:0] ERR_ADDR_HI = 12'h048;
  localparam bit [11:0] ERR_COUNT0 = 12'h060;
  localparam bit [11:0] FLT_STATUS = 12'h0C0;
  localparam bit [11:0] FLT_CLEAR = 12'h0C4;
  localparam bit [11:0] FLT_DROP_LO = 12'h0C8;
  localparam bit [11:0] FLT_DROP_HI = 12'h0CC;
  localparam bit [11:0] FLT_LINE0_LO = 12'h0D0;

  localparam int MALFORMED = 1;
  localparam int FILL = 2;
  localparam int WBACK = 3;
  localparam int WTHRU = 4;
  localparam int DATA_CE = 5;
  localparam int DATA_UE = 6;
  localparam int TAG_CE = 7;
  localparam int TAG_UE = 8;
  localparam int STATE = 9;
  localparam int FLT_OVF = 10;
  localparam int RDB_UE = 11;
  localparam int WDB_UE = 12;
  localparam int WBUF_UE = 13;
  localparam int MLB_UE = 14;
  localparam int BUF_CE = 15;

  function new(akg_env env);
    super.new(env);
    name = "error_log";
  endfunction

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    env.apb.read(addr, data, slverr);
    if (slverr) akg_report::fail($sformatf("%s: APB read of %03h answered PSLVERR", name, addr));
  endtask

  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    env.apb.write(addr, data, slverr);
    if (slverr) akg_report::fail($sformatf("%s: APB write of %03h answered PSLVERR", name, addr));
  endtask

  // Stop a test early on a slice without the error log, rather than fail every access
  task log_present(output bit present);
    bit [31:0] data;
    bit slverr;
    env.apb.read(ERR_STATUS, data, slverr);
    present = !slverr;
    if (slverr) akg_report::fail($sformatf("%s: ERR_STATUS answered PSLVERR, the slice has no error log", name));
  endtask

  // Clear the capture, every count and the interrupt causes
  task clear_log();
    reg_write(ERR_STATUS, 32'h100);
    for (int k = 0; k < 8; k++) reg_write(ERR_COUNT0 + 12'(4 * k), 0);
    reg_write(IRQ_STATUS, 32'h7);
  endtask

  task read_counts(output int unsigned counts[16]);
    bit [31:0] value;
    for (int k = 0; k < 8; k++) begin
      reg_read(ERR_COUNT0 + 12'(4 * k), value);
      counts[2*k] = value[15:0];
      counts[2*k+1] = value[31:16];
    end
  endtask

  // Expect the capture to hold the class and address, its count in a range, and no count of a
  // class outside the allowed mask. The log is then cleared.
  task expect_log(int code, bit [39:0] addr, int unsigned low, int unsigned high, string what,
                  bit [15:0] allowed = 0);
    bit [31:0] status;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] irq;
    int unsigned counts[16];
    idle(5);
    reg_read(ERR_STATUS, status);
    reg_read(ERR_ADDR_LO, addr_lo);
    reg_read(ERR_ADDR_HI, addr_hi);
    reg_read(IRQ_STATUS, irq);
    read_counts(counts);
    expect_true(status[8] && status[3:0] == code,
                $sformatf("%s: %s: ERR_STATUS %08h, expected VALID and class %0d", name, what, status, code));
    expect_true({addr_hi[7:0], addr_lo} == addr,
                $sformatf("%s: %s: ERR_ADDR %010h, expected %010h", name, what, {addr_hi[7:0], addr_lo}, addr));
    expect_true(irq[0], $sformatf("%s: %s: IRQ_STATUS %08h, expected ERROR", name, what, irq));
    expect_true(counts[code] >= low && counts[code] <= high,
                $sformatf("%s: %s: class %0d counted %0d, expected %0d to %0d", name, what, code, counts[code], low,
                          high));
    for (int c = 1; c < 16; c++)
      if (c != code && !allowed[c])
        expect_true(counts[c] == 0, $sformatf("%s: %s: class %0d counted %0d, expected none", name, what, c, counts[c]));
    clear_log();
  endtask

  // Expect nothing logged since the last clear
  task expect_quiet(string what);
    bit [31:0] status;
    int unsigned counts[16];
    idle(5);
    reg_read(ERR_STATUS, status);
    read_counts(counts);
    expect_true(!status[8], $sformatf("%s: %s: ERR_STATUS %08h, expected nothing logged", name, what, status));
    for (int c = 1; c < 16; c++)
      expect_true(counts[c] == 0, $sformatf("%s: %s: class %0d counted %0d, expected none", name, what, c, counts[c]));
    clear_log();
  endtask

  function bit [39:0] set_way_field(int unsigned set, int unsigned way);
    int unsigned set_w;
    set_w = $clog2(env.sets);
    return (40'(set) << 6) | (40'(way) << (6 + set_w));
  endfunction

  function bit [39:0] line_of(bit [39:0] addr);
    return {addr[39:6], 6'd0};
  endfunction

  function bit [11:0] buffer_field(int row, int unsigned ram_id);
    return 12'((ram_id << 8) | (row & 8'hFF));
  endfunction

  // Find the way that holds a line by its first half in bank 0, or -1
  task find_way(bit [39:0] addr, output int way);
    akg_ram_access bank;
    bit [AKG_RAM_MAX_W-1:0] value;
    bit [511:0] line;
    bit match;
    int unsigned set;
    way = -1;
    bank = ram("u_data.u_bank0");
    if (bank == null) return;
    set = env.set_of(addr);
    line = expected_line(addr);
    for (int unsigned w = 0; w < env.ways; w++) begin
      bank.peek(set * env.ways + w, value);
      match = 1;
      for (int i = 0; i < 4; i++) if (value[72*i+:64] != line[64*i+:64]) match = 0;
      if (match) begin
        way = int'(w);
        return;
      end
    end
    akg_report::fail($sformatf("%s: line %010h not found in bank 0 of set %0d", name, addr, set));
  endtask

  function string bank_ram(int unsigned half);
    return half == 0 ? "u_data.u_bank0" : "u_data.u_bank1";
  endfunction

  // Bring a line in clean by a read miss, or dirty by a write, and return its way
  task resident_line(bit dirty, output bit [39:0] addr, output int way);
    addr = fresh_line(fresh_set());
    if (dirty) write_line(addr);
    else read_line(addr);
    idle(50);
    find_way(addr, way);
  endtask

  task wait_fetch(bit [39:0] addr, int unsigned since, output bit seen);
    seen = 0;
    for (int unsigned i = since; i < env.mem.fetches.size(); i++)
      if (env.mem.fetches[i].line == addr[39:6]) seen = 1;
  endtask

  // Classes raised at the ports and by memory
  task port_classes();
    akg_axi_burst b;
    bit [39:0] addr;
    bit [39:0] victim;
    bit [1:0] codes[2];
    codes[0] = RESP_SLVERR;
    codes[1] = RESP_DECERR;

    // A malformed read and a malformed write
    addr = fresh_line(fresh_set());
    b = malformed(0, BAD_BURST_RSVD, addr);
    run_one(b);
    expect_log(MALFORMED, b.addr, 1, 1, "malformed read");
    b = malformed(1, BAD_FIXED_LONG, addr + 40'h40);
    run_one(b);
    expect_log(MALFORMED, b.addr, 1, 1, "malformed write");

    // Fetches answered SLVERR and DECERR
    foreach (codes[i]) begin
      addr = fresh_line(fresh_set());
      env.mem.r_error_line[addr[39:6]] = codes[i];
      b = line_op(0, addr, -1, 0);
      run_one(b);
      expect_true(b.done && b.rresp[0] == codes[i] && b.rresp[1] == codes[i],
                  $sformatf("%s: read of %010h answered %p, expected %0d", name, addr, b.rresp, codes[i]));
      env.mem.r_error_line.delete(addr[39:6]);
      expect_log(FILL, line_of(addr), 1, 1, $sformatf("fetch answered %0d", codes[i]));
    end

    // A write-back that fails once is retried and logs nothing
    victim = fresh_line(fresh_set());
    write_line(victim);
    env.mem.b_error_line[victim[39:6]] = RESP_SLVERR;
    env.mem.b_error_times[victim[39:6]] = 1;
    evict_set(env.set_of(victim));
    check_write_back(victim, $sformatf("%s write-back refused once", name));
    env.mem.b_error_line.delete(victim[39:6]);
    env.mem.b_error_times.delete(victim[39:6]);
    expect_quiet("write-back refused once");
    check_line(victim, $sformatf("%s write-back refused once", name));

    // A write-through refused by memory
    addr = fresh_line(fresh_set());
    reg_write(AKG_SLC_GMASK_OFFSET(0), 0);
    env.mem.b_error_line[addr[39:6]] = RESP_SLVERR;
    b = make(1, addr + 8, 0, 3, BURST_INCR, -1, 0);
    run_one(b);
    expect_true(b.done && b.bresp == RESP_SLVERR,
                $sformatf("%s: refused write-through of %010h answered %0d", name, addr, b.bresp));
    env.mem.b_error_line.delete(addr[39:6]);
    reg_write(AKG_SLC_GMASK_OFFSET(0), 32'hF >> (4 - env.ways / 4));
    expect_log(WTHRU, line_of(addr), 1, 1, "write-through refused");
  endtask

  // A write-back that fails twice enters the failed-line table and logs WBACK
  task fail_write_back(bit [39:0] addr);
    env.mem.b_error_line[addr[39:6]] = RESP_SLVERR;
    evict_set(env.set_of(addr));
    idle(200);
  endtask

  // Classes raised by the tag, state and data arrays
  task array_classes();
    akg_axi_burst b;
    akg_ram_access model;
    bit [39:0] addr;
    int unsigned first;
    int unsigned second;
    int unsigned set;
    int unsigned half;
    int way;
    bit seen;
    int unsigned fetches;

    // Data single-bit error, corrected and rewritten
    resident_line(1, addr, way);
    half = $urandom_range(1);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 1,
                $sformatf("half %0d of dirty line %010h", half, addr));
      check_line(addr, $sformatf("%s data single-bit", name));
      expect_log(DATA_CE, set_way_field(set, way), 1, 2, "data single-bit error");
    end

    // Data double-bit error in a clean line, retired so the next read fetches memory's copy
    resident_line(0, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2,
                $sformatf("half %0d of clean line %010h", half, addr));
      env.scoreboard.may_fail[addr[39:6]] = 2'b01 << half;
      read_line(addr);
      idle(200);
      env.scoreboard.may_fail.delete(addr[39:6]);
      fetches = env.mem.fetches.size();
      check_line(addr, $sformatf("%s data double-bit, after the retire", name));
      wait_fetch(addr, fetches, seen);
      expect_true(seen, $sformatf("%s: read of retired line %010h did not fetch", name, addr));
      restore_last();
      expect_log(DATA_UE, set_way_field(set, way), 1, 2, "data double-bit error in a clean line");
    end

    // Tag error in copy 0
    resident_line(1, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      model = ram(tag_ram(way));
      if (model != null) model.flip_bit(set, $urandom_range(tag_entry_width() - 1));
      check_line(addr, $sformatf("%s tag one copy", name));
      expect_log(TAG_CE, set_way_field(set, way), 1, 2, "tag error in one copy");
    end

    // Tag errors in both copies of a clean line's way
    resident_line(0, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      model = ram(tag_ram(way));
      // Make each copy uncorrectable with two flipped bits
      if (model != null) begin
        for (int copy = 0; copy < 2; copy++) begin
          first = $urandom_range(tag_entry_width() - 1);
          do second = $urandom_range(tag_entry_width() - 1); while (second == first);
          model.flip_bit(set, copy * tag_entry_width() + first);
          model.flip_bit(set, copy * tag_entry_width() + second);
        end
      end
      b = line_op(0, addr, -1, 0);
      env.scoreboard.expect_read_error(b, addr[39:6], 2'b11);
      run_one(b);
      expect_true(b.done && b.rresp[0] == RESP_SLVERR && b.rresp[1] == RESP_SLVERR,
                  $sformatf("%s: read of %010h with both tag copies bad answered %p", name, addr, b.rresp));
      idle(50);
      check_line(addr, $sformatf("%s tag both copies, after the invalidation", name));
      expect_log(TAG_UE, set_way_field(set, way), 1, 1, "tag errors in both copies");
    end

    // Replacement state parity
    set = fresh_set();
    model = ram("u_repl.u_state_ram");
    if (model != null) model.flip_bit(set, $urandom_range(model.width - 1));
    addr = fresh_line(set);
    read_line(addr);
    expect_log(STATE, 40'(set) << 6, 1, 1, "replacement state error");
  endtask

  // An eviction ignores its strobes, so a strobe error may go unread, but one that is read is
  // logged against the entry
  task expect_strobe_log(int unsigned count);
    bit [31:0] status;
    bit [31:0] addr_lo;
    idle(5);
    reg_read(ERR_STATUS, status);
    reg_read(ERR_ADDR_LO, addr_lo);
    if (status[8])
      expect_true(status[3:0] == (count == 1 ? BUF_CE : WBUF_UE) && addr_lo == 32'(buffer_field(last_row, 3)),
                  $sformatf("%s: eviction strobes: ERR_STATUS %08h ERR_ADDR_LO %08h, expected class %0d at %03h", name,
                            status, addr_lo, count == 1 ? BUF_CE : WBUF_UE, buffer_field(last_row, 3)));
    clear_log();
  endtask

  // Buffer RAM classes, after each flip of the buffer test
  task buffer_classes();
    int unsigned half;
    for (int unsigned count = 1; count <= 2; count++) begin
      half = $urandom_range(1);
      read_buffer(half, count);
      expect_log(count == 1 ? BUF_CE : RDB_UE, buffer_field(last_row, 1), 1, 1, "read data buffer");
      write_buffer(count);
      expect_log(count == 1 ? BUF_CE : WDB_UE, buffer_field(last_row, 2), 1, 1, "write data buffer, fill target");
      write_buffer_through(count);
      expect_log(count == 1 ? BUF_CE : WDB_UE, buffer_field(last_row, 2), 1, 1, "write data buffer, write-through");

      // The forward and the write-back each read the flipped half, and the poisoned line is
      // then fetched with an error
      write_back_data(count);
      expect_log(count == 1 ? BUF_CE : WBUF_UE, buffer_field(last_row, 3), 1, 5, "write-back data",
                 count == 2 ? 16'h1 << FILL : 16'h0);
      write_back_strobes(count);
      expect_strobe_log(count);
      write_back_through(count);
      expect_log(count == 1 ? BUF_CE : WBUF_UE, buffer_field(last_row, 3), 1, 2, "write-back data, write-through");
      line_buffer(count);
      expect_log(count == 1 ? BUF_CE : MLB_UE, buffer_field(last_row, 4), 1, 1, "MSHR line buffer",
                 count == 2 ? 16'h1 << DATA_UE : 16'h0);
    end
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    clear_log();
    port_classes();
    array_classes();
    buffer_classes();
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// The failed-line table: four lines that failed twice, a fifth that overflows, and the clears
class akg_test_failed_lines extends akg_error_log_test;
  function new(akg_env env);
    super.new(env);
    name = "failed_lines";
  endfunction

  task expect_flt(bit [3:0] valid, bit overflow, string what);
    bit [31:0] status;
    reg_read(FLT_STATUS, status);
    expect_true(status[3:0] == valid && status[8] == overflow,
                $sformatf("%s: %s: FLT_STATUS %08h, expected entries %04b and overflow %0d", name, what, status, valid,
                          overflow));
  endtask

  task expect_flt_line(bit [11:0] lo, bit [39:0] addr, string what);
    bit [31:0] value_lo;
    bit [31:0] value_hi;
    reg_read(lo, value_lo);
    reg_read(lo + 12'h4, value_hi);
    expect_true({value_hi[7:0], value_lo} == addr,
                $sformatf("%s: %s holds %010h, expected %010h", name, what, {value_hi[7:0], value_lo}, addr));
  endtask

  // Expect a read, or a write that then changes nothing, to be answered SLVERR
  task expect_refused(bit write, bit [39:0] addr, string what);
    akg_axi_burst b;
    int unsigned fetches;
    b = line_op(write, addr, -1, 0);
    if (write) env.scoreboard.expect_write_refused(b);
    else env.scoreboard.expect_read_error(b, addr[39:6], 2'b11);
    fetches = env.mem.fetches.size();
    run_one(b);
    if (write)
      expect_true(b.done && b.bresp == RESP_SLVERR,
                  $sformatf("%s: %s: write of %010h answered %0d, expected SLVERR", name, what, addr, b.bresp));
    else
      expect_true(b.done && b.rresp[0] == RESP_SLVERR && b.rresp[1] == RESP_SLVERR,
                  $sformatf("%s: %s: read of %010h answered %p, expected SLVERR", name, what, addr, b.rresp));
    expect_true(env.mem.fetches.size() == fetches,
                $sformatf("%s: %s: an access to %010h fetched from memory", name, what, addr));
  endtask

  virtual task body();
    bit present;
    bit [39:0] lines[$];
    bit [39:0] hit;
    bit [31:0] irq;
    bit [31:0] status;
    int unsigned counts[16];
    log_present(present);
    if (!present) return;
    clear_log();

    // A line to hit while misses are refused
    hit = fresh_line(fresh_set());
    write_line(hit);

    // Four lines fail twice and fill the table in entry order
    for (int i = 0; i < 5; i++) begin
      lines.push_back(fresh_line(fresh_set()));
      write_line(lines[i]);
    end
    for (int i = 0; i < 4; i++) begin
      fail_write_back(lines[i]);
      expect_flt(4'((1 << (i + 1)) - 1), 0, $sformatf("line %0d failed twice", i));
      expect_flt_line(FLT_LINE0_LO + 12'(8 * i), line_of(lines[i]), $sformatf("FLT_LINE%0d", i));
      reg_read(IRQ_STATUS, irq);
      expect_true(irq[2], $sformatf("%s: IRQ_STATUS %08h after line %0d failed, expected FLT", name, irq, i));
      expect_log(WBACK, line_of(lines[i]), 1, 1, $sformatf("line %0d failed twice", i));
    end
    akg_report::info($sformatf("%s: table full", name));

    // A line in the table is answered SLVERR for reads and writes
    expect_refused(0, lines[1], "line in the table");
    expect_refused(1, lines[2], "line in the table");
    expect_quiet("accesses to lines in the table");

    // The fifth is dropped and sets the overflow. The misses that evict it are refused from then on.
    env.scoreboard.any_read_error = 1;
    fail_write_back(lines[4]);
    env.scoreboard.any_read_error = 0;
    expect_flt(4'hF, 1, "fifth line failed twice");
    expect_flt_line(FLT_DROP_LO, line_of(lines[4]), "FLT_DROP");
    read_counts(counts);
    expect_true(counts[FLT_OVF] == 1 && counts[WBACK] <= 1,
                $sformatf("%s: fifth line counted FLT_OVF %0d and WBACK %0d, expected 1 and at most 1", name,
                          counts[FLT_OVF], counts[WBACK]));

    // WBACK and FLT_OVF may be raised in one cycle, when the tag pipe's source is captured first
    reg_read(ERR_STATUS, status);
    expect_true(status[8] && (status[3:0] == FLT_OVF || status[3:0] == WBACK),
                $sformatf("%s: ERR_STATUS %08h after the drop, expected FLT_OVF or WBACK", name, status));
    expect_flt_line(ERR_ADDR_LO, line_of(lines[4]), "ERR_ADDR after the drop");
    clear_log();

    // Every miss is refused while the overflow is set, in every partition, and hits still hit
    expect_refused(0, fresh_line(fresh_set()), "miss while overflowed");
    expect_refused(1, fresh_line(fresh_set()), "write miss while overflowed");
    expect_refused(0, lines[4], "dropped line while overflowed");
    check_line(hit, $sformatf("%s hit while overflowed", name), env.parts - 1);

    // Clear the overflow, then entry 1
    reg_write(FLT_CLEAR, 32'h100);
    expect_flt(4'hF, 0, "overflow cleared");
    expect_flt_line(FLT_DROP_LO, 0, "FLT_DROP after the clear");
    check_line(fresh_line(fresh_set()), $sformatf("%s miss after the overflow clear", name));
    expect_refused(0, lines[1], "line 1 still in the table");
    reg_write(FLT_CLEAR, 32'h2);
    expect_flt(4'b1101, 0, "entry 1 cleared");
    read_line(lines[1]);
    foreach (lines[i]) env.mem.b_error_line.delete(lines[i][39:6]);
    reg_write(FLT_CLEAR, 32'h10F);
    expect_flt(4'h0, 0, "every entry cleared");
    expect_quiet("clears");
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Retires after uncorrectable data in reads and read-modify-writes
class akg_test_retire_lines extends akg_error_log_test;
  function new(akg_env env);
    super.new(env);
    name = "retire_lines";
  endfunction

  // Return whether memory took a write of the line since the given count of writes
  function bit written(bit [39:0] addr, int unsigned since, output bit poisoned);
    poisoned = 0;
    for (int unsigned i = since; i < env.mem.writes.size(); i++) begin
      if (env.mem.writes[i].line == addr[39:6]) begin
        poisoned = env.mem.poison.exists(addr[39:6]) && env.mem.poison[addr[39:6]];
        return 1;
      end
    end
    return 0;
  endfunction

  // Return the strobes of the first write of the line since the given count of writes
  function bit [63:0] written_strobes(bit [39:0] addr, int unsigned since);
    for (int unsigned i = since; i < env.mem.writes.size(); i++)
      if (env.mem.writes[i].line == addr[39:6]) return env.mem.writes[i].strb;
    return '0;
  endfunction

  virtual task body();
    bit present;
    akg_axi_burst first;
    akg_axi_burst second;
    bit [39:0] addr;
    int unsigned set;
    int unsigned half;
    int unsigned writes;
    int unsigned fetches;
    int way;
    bit seen;
    bit poisoned;
    log_present(present);
    if (!present) return;
    clear_log();

    // An uncorrectable read of a clean line, then a miss that returns memory's copy
    resident_line(0, addr, way);
    set = env.set_of(addr);
    half = $urandom_range(1);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("clean line %010h", addr));
      first = line_op(0, addr, -1, 0);
      env.scoreboard.expect_read_error(first, addr[39:6], 2'b01 << half);
      writes = env.mem.writes.size();
      run_one(first);
      idle(100);
      fetches = env.mem.fetches.size();
      check_line(addr, $sformatf("%s clean line after the retire", name));
      wait_fetch(addr, fetches, seen);
      expect_true(seen, $sformatf("%s: read of retired clean line %010h did not fetch", name, addr));
      expect_true(!written(addr, writes, poisoned), $sformatf("%s: retired clean line %010h was written back", name,
                                                              addr));
      restore_last();
      expect_log(DATA_UE, set_way_field(set, way), 1, 2, "uncorrectable read of a clean line");
    end

    // An uncorrectable read of a dirty line, written back with poison by its retire
    resident_line(1, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("dirty line %010h", addr));
      first = line_op(0, addr, -1, 0);
      env.scoreboard.expect_read_error(first, addr[39:6], 2'b01 << half);
      writes = env.mem.writes.size();
      run_one(first);
      idle(200);
      expect_true(written(addr, writes, poisoned) && poisoned,
                  $sformatf("%s: retired dirty line %010h was not written back with poison", name, addr));
      first = line_op(0, addr, -1, 0);
      run_one(first);
      expect_true(first.done && first.rresp[0] == RESP_SLVERR && first.rresp[1] == RESP_SLVERR,
                  $sformatf("%s: read of poisoned line %010h answered %p", name, addr, first.rresp));
      restore_last();
      expect_log(DATA_UE, set_way_field(set, way), 2, 3, "uncorrectable read of a dirty line", 16'h1 << FILL);
    end

    // A dirty victim with a double-bit error, evicted without being read, is written back with poison
    resident_line(1, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("dirty victim %010h", addr));
      writes = env.mem.writes.size();
      evict_set(set);
      idle(200);
      expect_true(written(addr, writes, poisoned) && poisoned,
                  $sformatf("%s: dirty victim %010h was not written back with poison", name, addr));
      first = line_op(0, addr, -1, 0);
      run_one(first);
      expect_true(first.done && first.rresp[0] == RESP_SLVERR && first.rresp[1] == RESP_SLVERR,
                  $sformatf("%s: read of poisoned victim %010h answered %p", name, addr, first.rresp));
      restore_last();
      expect_log(DATA_UE, set_way_field(set, way), 1, 2, "double-bit error in a dirty victim", 16'h1 << FILL);
    end

    // A failed read-modify-write on a clean line is dropped without a write-back
    resident_line(0, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("clean line %010h", addr));
      first = make(1, addr + 40'(32 * half), 0, 5, BURST_INCR, -1, 0);
      first.wstrb[0][$urandom_range(31)] = 0;
      env.scoreboard.expect_write_refused(first);
      writes = env.mem.writes.size();
      run_one(first);
      expect_true(first.done && first.bresp == RESP_SLVERR,
                  $sformatf("%s: failed read-modify-write of %010h answered %0d", name, addr, first.bresp));
      idle(200);
      expect_true(!written(addr, writes, poisoned),
                  $sformatf("%s: clean line %010h of a failed read-modify-write was written back", name, addr));
      fetches = env.mem.fetches.size();
      check_line(addr, $sformatf("%s failed read-modify-write, clean", name));
      wait_fetch(addr, fetches, seen);
      expect_true(seen, $sformatf("%s: read of retired line %010h did not fetch", name, addr));
      restore_last();
      expect_log(DATA_UE, set_way_field(set, way), 1, 2, "failed read-modify-write of a clean line");
    end

    // A write behind the failed one makes the retire write back the words it wrote, without poison
    resident_line(0, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("clean line %010h", addr));
      first = make(1, addr + 40'(32 * half), 0, 5, BURST_INCR, -1, 0);
      first.wstrb[0][$urandom_range(31)] = 0;
      second = make(1, addr + 40'(32 * (1 - half)), 0, 5, BURST_INCR, -1, 0);
      env.scoreboard.expect_write_refused(first);
      note_write(second);
      writes = env.mem.writes.size();
      send(first);
      send(second);
      env.axi.wait_done(first, 50000);
      env.axi.wait_done(second, 50000);
      expect_true(first.done && first.bresp == RESP_SLVERR,
                  $sformatf("%s: failed read-modify-write of %010h answered %0d", name, addr, first.bresp));
      expect_true(second.done && second.bresp == RESP_OKAY,
                  $sformatf("%s: write behind it to %010h answered %0d", name, addr, second.bresp));
      idle(200);
      expect_true(written(addr, writes, poisoned) && !poisoned,
                  $sformatf("%s: line %010h written behind a failed read-modify-write was not written back, or with poison",
                            name, addr));
      expect_true(written_strobes(addr, writes) == {32'(0), 32'hffff_ffff} << (32 * (1 - half)),
                  $sformatf("%s: write-back of %010h strobed %016h, not the second write's half", name,
                            addr, written_strobes(addr, writes)));
      restore_last();
      fetches = env.mem.fetches.size();
      check_line(addr, $sformatf("%s failed read-modify-write followed by a write", name));
      wait_fetch(addr, fetches, seen);
      expect_true(seen, $sformatf("%s: read of retired line %010h did not fetch", name, addr));
      expect_log(DATA_UE, set_way_field(set, way), 2, 3, "failed read-modify-write followed by a write",
                 16'h1 << FILL);
    end
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// The patrol scrubber in an idle slice
class akg_test_scrub extends akg_error_log_test;
  int unsigned limit = 1000000;

  function new(akg_env env);
    super.new(env);
    name = "scrub";
  endfunction

  virtual task body();
    bit present;
    akg_ram_access bank;
    bit [AKG_RAM_MAX_W-1:0] original;
    bit [AKG_RAM_MAX_W-1:0] value;
    bit [39:0] addr;
    int unsigned set;
    int unsigned half;
    int unsigned waited;
    int unsigned fetches;
    int unsigned counts[16];
    int way;
    bit seen;
    log_present(present);
    if (!present) return;
    clear_log();

    // A single-bit error is corrected in the RAM without any access
    resident_line(1, addr, way);
    set = env.set_of(addr);
    half = $urandom_range(1);
    bank = ram(bank_ram(half));
    if (way >= 0 && bank != null) begin
      bank.peek(set * env.ways + way, original);
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 1, $sformatf("dirty line %010h", addr));
      waited = 0;
      do begin
        idle(500);
        waited += 500;
        bank.peek(set * env.ways + way, value);
      end while (value != original && waited < limit);
      expect_true(value == original, $sformatf("%s: row of %010h not corrected within %0d idle cycles", name, addr,
                                               limit));
      akg_report::info($sformatf("%s: single-bit error corrected after about %0d cycles", name, waited));
      expect_log(DATA_CE, set_way_field(set, way), 1, 1, "scrubbed single-bit error");
      check_line(addr, $sformatf("%s single-bit", name));
    end

    // A double-bit error in a clean line is retired, so the next read fetches memory's copy
    resident_line(0, addr, way);
    set = env.set_of(addr);
    if (way >= 0) begin
      flip_word(bank_ram(half), set * env.ways + way, $urandom_range(3), 2, $sformatf("clean line %010h", addr));
      waited = 0;
      do begin
        idle(500);
        waited += 500;
        read_counts(counts);
      end while (counts[DATA_UE] == 0 && waited < limit);
      idle(100);
      akg_report::info($sformatf("%s: double-bit error found after about %0d cycles", name, waited));
      expect_log(DATA_UE, set_way_field(set, way), 1, 1, "scrubbed double-bit error");
      fetches = env.mem.fetches.size();
      check_line(addr, $sformatf("%s double-bit, after the retire", name));
      wait_fetch(addr, fetches, seen);
      expect_true(seen, $sformatf("%s: read of scrubbed line %010h did not fetch", name, addr));
      restore_last();
    end
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// The scrubber control register on an idle slice: the reset interval, no reads while disabled, a
// slower interval, the floor of four cycles, and a single-bit error repaired at the slower interval
class akg_test_scrub_control extends akg_error_log_test;
  localparam bit [11:0] SCRUB_CTRL = AKG_SLC_SCRUB_CTRL_OFFSET;
  int unsigned slow = 37;
  int unsigned quiet_cycles = 20000;
  akg_ram_access banks[2];

  function new(akg_env env);
    super.new(env);
    name = "scrub_control";
  endfunction

  // Count the reads of both banks over an idle window, which on an idle slice are scrub reads
  task check_reads(int unsigned cycles, int unsigned interval, string what);
    longint unsigned expected;
    foreach (banks[b]) banks[b].clear_reads();
    idle(cycles);
    expected = interval == 0 ? 0 : cycles / interval;
    foreach (banks[b]) begin
      akg_report::info($sformatf("%s: %s: bank %0d read %0d rows in %0d cycles, gaps %0d to %0d", name, what, b,
                                 banks[b].reads, cycles, banks[b].reads > 1 ? banks[b].gap_min : 0,
                                 banks[b].gap_max));
      if (interval == 0) begin
        expect_true(banks[b].reads == 0, $sformatf("%s: %s: bank %0d read %0d rows while disabled", name, what, b,
                                                   banks[b].reads));
      end else begin
        expect_true(banks[b].reads + 1 >= expected && banks[b].reads <= expected + 1,
                    $sformatf("%s: %s: bank %0d read %0d rows in %0d cycles, expected %0d", name, what, b,
                              banks[b].reads, cycles, expected));
        expect_true(banks[b].gap_min == interval && banks[b].gap_max == interval,
                    $sformatf("%s: %s: bank %0d gaps %0d to %0d, expected %0d", name, what, b, banks[b].gap_min,
                              banks[b].gap_max, interval));
      end
    end
  endtask

  // Write the control and wait until the scrubber has taken it
  task set_control(bit enable, int unsigned interval);
    reg_write(SCRUB_CTRL, AKG_SLC_SCRUB_CTRL(enable, interval));
    idle(2 * AKG_SLC_SCRUB_INTERVAL_MIN + slow);
  endtask

  virtual task body();
    bit present;
    bit [31:0] value;
    bit [AKG_RAM_MAX_W-1:0] original;
    bit [AKG_RAM_MAX_W-1:0] now;
    bit [39:0] addr;
    int unsigned half;
    int unsigned set;
    int unsigned row;
    int way;
    log_present(present);
    if (!present) return;
    banks[0] = ram(bank_ram(0));
    banks[1] = ram(bank_ram(1));
    if (banks[0] == null || banks[1] == null) return;
    clear_log();

    // The reset value keeps one read in four cycles
    reg_read(SCRUB_CTRL, value);
    expect_true(value == AKG_SLC_SCRUB_CTRL_RESET,
                $sformatf("%s: SCRUB_CTRL read %08h after reset, expected %08h", name, value, AKG_SLC_SCRUB_CTRL_RESET));
    check_reads(4000, AKG_SLC_SCRUB_INTERVAL_MIN, "reset value");

    // Disable, then put a dirty line with a single-bit error a little ahead of where it stopped
    set_control(0, slow);
    set = (banks[0].last_read_row / env.ways + 2) % env.sets;
    used_set[set] = 1;
    addr = fresh_line(set);
    write_line(addr);
    idle(50);
    find_way(addr, way);
    if (way < 0) return;
    row = set * env.ways + way;
    half = $urandom_range(1);
    banks[half].peek(row, original);
    flip_word(bank_ram(half), row, $urandom_range(3), 1, $sformatf("dirty line %010h ahead of the scrubber", addr));

    // A disabled scrubber reads nothing and leaves the error in place
    check_reads(quiet_cycles, 0, "disabled");
    banks[half].peek(row, now);
    expect_true(now != original, $sformatf("%s: row %0d corrected while the scrubber was disabled", name, row));
    expect_quiet("disabled");

    // A slower interval holds, and the scrubber reaches the row and repairs it
    set_control(1, slow);
    check_reads(slow * 400, slow, $sformatf("interval %0d", slow));
    banks[half].peek(row, now);
    expect_true(now == original, $sformatf("%s: row %0d of %010h not repaired at interval %0d", name, row, addr, slow));
    expect_log(DATA_CE, set_way_field(set, way), 1, 1, "single-bit error at the slower interval");
    check_line(addr, $sformatf("%s repaired line", name));

    // Intervals below four cycles act as four
    set_control(1, 1);
    check_reads(2000, AKG_SLC_SCRUB_INTERVAL_MIN, "interval 1");

    // Put the reset value back
    reg_write(SCRUB_CTRL, AKG_SLC_SCRUB_CTRL_RESET);
    reg_read(SCRUB_CTRL, value);
    expect_true(value == AKG_SLC_SCRUB_CTRL_RESET, $sformatf("%s: SCRUB_CTRL read %08h after restoring it", name, value));
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Memory refusing many fetches and write-backs while data and tag bits flip under traffic
class akg_test_error_storm extends akg_error_log_test;
  function new(akg_env env);
    super.new(env);
    name = "error_storm";
  endfunction

  // Flip one or two bits of a data row, or one bit of a tag copy, in the traffic's sets
  task flip_some(bit [39:0] base, int unsigned window_lines);
    akg_ram_access model;
    int unsigned set;
    int unsigned way;
    int unsigned word;
    int unsigned first;
    int unsigned second;
    set = env.set_of(base + 40'(64 * $urandom_range(window_lines - 1)));
    way = $urandom_range(env.ways - 1);
    if ($urandom_range(3) == 0) begin
      model = ram(tag_ram(way));
      if (model != null) model.flip_bit(set, $urandom_range(tag_entry_width() - 1));
      return;
    end
    model = ram(bank_ram($urandom_range(1)));
    if (model == null) return;
    word = $urandom_range(3);
    first = $urandom_range(71);
    model.flip_bit(set * env.ways + way, 72 * word + first);
    if ($urandom_range(1)) begin
      do second = $urandom_range(71); while (second == first);
      model.flip_bit(set * env.ways + way, 72 * word + second);
    end
  endtask

  // Count the line operations of a burst, one for each run of beats in one line, or none when
  // the burst is malformed
  function int unsigned line_ops(akg_axi_burst b);
    int unsigned ops;
    bit [33:0] line;
    if (b.check_addr(env.parts) != BAD_NONE) return 0;
    if (b.write && b.check_wlast() != BAD_NONE) return 0;
    if (b.burst == BURST_FIXED) return 1;
    ops = 1;
    line = b.beat_addr(0) >> 6;
    for (int unsigned i = 1; i < b.beats(); i++) begin
      if (b.beat_addr(i) >> 6 != line) ops++;
      line = b.beat_addr(i) >> 6;
    end
    return ops;
  endfunction

  // Tell whether a full-line write at the memory port may be a write's own write-through, which
  // needs every byte of the line from the write and memory's answer within the write's lifetime
  function bit through_of(akg_axi_burst b, akg_mem_event_t event_);
    bit [63:0] mask;
    bit [511:0] data;
    bit [39:0] a;
    int unsigned low;
    int unsigned high;
    int unsigned index;
    if (!b.write || !b.done || event_.cycle + 2 < b.addr_cycle || event_.cycle > b.done_cycle + 2) return 0;
    mask = 0;
    for (int unsigned i = 0; i < b.beats(); i++) begin
      a = b.beat_addr(i);
      if (a[39:6] != event_.line) continue;
      b.lanes(i, low, high);
      for (int unsigned k = low; k <= high; k++) begin
        if (!b.wstrb[i][k]) continue;
        index = 32 * int'(a[5]) + k;
        mask[index] = 1;
        data[index*8+:8] = b.wdata[i][k*8+:8];
      end
    end
    return mask == '1 && data == event_.data;
  endfunction

  task clear_counters();
    for (int unsigned p = 0; p < env.parts; p++) begin
      reg_write(AKG_SLC_CNT_HIT_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_MISS_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_EVICT_OFFSET(p), 0);
      reg_write(AKG_SLC_CNT_WBACK_OFFSET(p), 0);
    end
  endtask

  // Check every partition's counters against the line operations sent and the write-backs that
  // memory took. Only the sum of HIT and MISS is exact, because the split depends on timing.
  task check_counters(akg_axi_burst sent[$], int unsigned writes, int unsigned writes_end, int unsigned uncorrectable);
    bit [31:0] hit;
    bit [31:0] miss;
    bit [31:0] evict;
    bit [31:0] wback;
    longint unsigned ops[AKG_SLC_CNT_MAX_PARTS];
    longint unsigned wback_total;
    int unsigned evictions;
    int unsigned throughs;
    int unsigned floor;
    bit through;

    // Sum the expected line operations per requester
    foreach (ops[p]) ops[p] = 0;
    foreach (sent[i]) ops[sent[i].user[1:0]] += line_ops(sent[i]);

    // Check each partition
    wback_total = 0;
    for (int unsigned p = 0; p < env.parts; p++) begin
      reg_read(AKG_SLC_CNT_HIT_OFFSET(p), hit);
      reg_read(AKG_SLC_CNT_MISS_OFFSET(p), miss);
      reg_read(AKG_SLC_CNT_EVICT_OFFSET(p), evict);
      reg_read(AKG_SLC_CNT_WBACK_OFFSET(p), wback);
      akg_report::info($sformatf("%s: partition %0d counted HIT %0d MISS %0d EVICT %0d WBACK %0d, %0d line operations sent",
                                 name, p, hit, miss, evict, wback, ops[p]));
      expect_true(longint'(hit) + longint'(miss) == ops[p],
                  $sformatf("%s: partition %0d HIT %0d + MISS %0d = %0d, expected %0d line operations", name, p, hit,
                            miss, longint'(hit) + longint'(miss), ops[p]));
      expect_true(evict <= miss, $sformatf("%s: partition %0d EVICT %0d exceeds MISS %0d", name, p, evict, miss));
      expect_true(wback <= evict, $sformatf("%s: partition %0d WBACK %0d exceeds EVICT %0d", name, p, wback, evict));
      wback_total += wback;
    end

    // Bound the write-backs from below by the full-line writes that memory took. A write-through
    // of a whole line looks the same, so every write that may be one is left out. Each eviction
    // lands at most once, and a retire's write-back, which counts nothing, follows an
    // uncorrectable read.
    evictions = 0;
    throughs = 0;
    for (int unsigned i = writes; i < writes_end; i++) begin
      if (env.mem.writes[i].strb != '1) continue;
      through = 0;
      foreach (sent[k]) if (through_of(sent[k], env.mem.writes[i])) through = 1;
      if (through) throughs++;
      else evictions++;
    end
    floor = evictions > uncorrectable ? evictions - uncorrectable : 0;
    akg_report::info($sformatf("%s: WBACK %0d over all partitions, %0d full-line writes taken (%0d may be write-throughs), %0d uncorrectable reads",
                               name, wback_total, evictions + throughs, throughs, uncorrectable));
    expect_true(wback_total >= floor,
                $sformatf("%s: WBACK %0d over all partitions, expected at least %0d for %0d full-line writes that are not write-throughs and %0d uncorrectable reads",
                          name, wback_total, floor, evictions, uncorrectable));
  endtask

  virtual task body();
    bit present;
    akg_axi_burst b;
    akg_axi_burst sent[$];
    bit [39:0] base;
    bit [31:0] status;
    int unsigned counts[16];
    int unsigned fetch_errors;
    int unsigned write_errors;
    int unsigned partial;
    int unsigned full;
    int unsigned lost;
    int unsigned window = 8;
    int unsigned writes;
    int unsigned writes_end;
    bit [31:0] flt;
    log_present(present);
    if (!present) return;
    clear_log();
    base = 40'h00_3000_0000;
    fetch_errors = env.mem.fetch_errors.size();
    write_errors = env.mem.write_errors.size();
    lost = env.scoreboard.lines_lost;
    env.scoreboard.any_read_error = 1;
    env.scoreboard.any_write_error = 1;
    env.mem.r_error_pct = 20;
    env.mem.b_error_pct = 25;
    writes = env.mem.writes.size();
    clear_counters();

    // Random traffic on eight sets, with three times as many tags as ways so that dirty lines are
    // evicted, and flips between the bursts
    for (int i = 0; i < 600; i++) begin
      b = random_burst($urandom_range(1), base + 40'($urandom_range(3 * env.ways - 1)) * 40'(64 * env.sets), window,
                       4);
      send(b);
      sent.push_back(b);
      if (i % 10 == 0) flip_some(base, window);
      if (i % 50 == 49) begin
        akg_report::info($sformatf("%s: %0d bursts sent", name, i + 1));
        idle($urandom_range(200));
      end
      if (env.axi.pending() > 48) idle(20);
    end
    env.drain(400000);
    env.mem.r_error_pct = 0;
    env.mem.b_error_pct = 0;
    idle(2000);

    // Compare the counts with what memory answered. A refused full-line write may be a
    // write-through or an eviction, so WBACK and WTHRU are bounded rather than exact.
    writes_end = env.mem.writes.size();
    read_counts(counts);
    reg_read(ERR_STATUS, status);
    reg_read(FLT_STATUS, flt);
    fetch_errors = env.mem.fetch_errors.size() - fetch_errors;
    lost = env.scoreboard.lines_lost - lost;
    partial = 0;
    full = 0;
    for (int unsigned i = write_errors; i < env.mem.write_errors.size(); i++) begin
      if (env.mem.write_errors[i].strb == '1) full++;
      else partial++;
    end
    akg_report::info($sformatf("%s: counts %p, %0d fetch errors, %0d partial and %0d full-line writes refused, %0d lines refused twice",
                               name, counts, fetch_errors, partial, full, lost));
    expect_true(status[8], $sformatf("%s: ERR_STATUS %08h, expected a capture", name, status));
    expect_true(counts[FILL] == (fetch_errors > 16'hFFFF ? 16'hFFFF : fetch_errors),
                $sformatf("%s: FILL counted %0d, memory refused %0d fetches", name, counts[FILL], fetch_errors));
    expect_true(counts[WBACK] <= lost && counts[WBACK] + counts[WTHRU] >= lost + partial &&
                2 * counts[WBACK] + counts[WTHRU] <= partial + full && counts[WTHRU] >= partial,
                $sformatf("%s: WBACK %0d and WTHRU %0d do not fit %0d lines refused twice and %0d partial and %0d full-line writes refused",
                          name, counts[WBACK], counts[WTHRU], lost, partial, full));
    expect_true(counts[FLT_OVF] == (counts[WBACK] > 4 ? counts[WBACK] - 4 : 0),
                $sformatf("%s: FLT_OVF counted %0d with WBACK %0d", name, counts[FLT_OVF], counts[WBACK]));
    expect_true(flt[3:0] == 4'((1 << (counts[WBACK] > 4 ? 4 : counts[WBACK])) - 1) && flt[8] == (counts[WBACK] > 4),
                $sformatf("%s: FLT_STATUS %08h with WBACK %0d", name, flt, counts[WBACK]));
    check_counters(sent, writes, writes_end, counts[DATA_UE]);
    reg_write(FLT_CLEAR, 32'h10F);
    clear_log();
    env.scoreboard.any_read_error = 0;
    env.scoreboard.any_write_error = 0;
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the error log test of the given name, or null
function automatic akg_test akg_create_error_log_test(string name, akg_env env);
  akg_error_log_test error_log;
  akg_test_failed_lines failed_lines;
  akg_test_retire_lines retire_lines;
  akg_test_scrub scrub;
  akg_test_scrub_control scrub_control;
  akg_test_error_storm error_storm;
  case (name)
    "error_log": begin error_log = new(env); return error_log; end
    "failed_lines": begin failed_lines = new(env); return failed_lines; end
    "retire_lines": begin retire_lines = new(env); return retire_lines; end
    "scrub": begin scrub = new(env); return scrub; end
    "scrub_control": begin scrub_control = new(env); return scrub_control; end
    "error_storm": begin error_storm = new(env); return error_storm; end
    default: return null;
  endcase
endfunction
