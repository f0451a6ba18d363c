// Requests and register writes that meet

typedef enum int {
  MEET_HIT,
  MEET_COUNT,
  MEET_CAPTURE,
  MEET_OVERFLOW,
  MEET_IRQ
} akg_meet_kind_e;

// Placement of APB transfers and stimuli at chosen edges. Every edge below is a cycle count as the
// clocking blocks sample it. A write takes effect at the edge that samples its access phase, and a
// read returns the value held in its setup phase, so a read sampled at edge d shows every update
// made up to edge d - 2.
class akg_meet_test extends akg_error_log_test;
  localparam bit [11:0] IRQ_ENABLE_ADDR = 12'h018;

  int send_lead;
  bit [39:0] hit_line;
  bit [39:0] next_bad = 40'h51_0000_0000;
  longint unsigned irq_high;

  function new(akg_env env);
    super.new(env);
    name = "meet";
  endfunction

  task wait_edge(longint unsigned edge_);
    while (env.sys.cb.cycle < edge_) @(env.sys.cb);
  endtask

  // Make one APB transfer whose access phase is sampled at the given edge, or as soon after it as
  // the port allows, and return the edge it got
  task apb_at(longint unsigned edge_, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
              output bit [31:0] rdata, output longint unsigned done);
    bit slverr;
    wait_edge(edge_ - 3);
    if (write) env.apb.write(addr, wdata, slverr, strb);
    else env.apb.read(addr, rdata, slverr);
    done = env.apb.done_cycle;
    expect_true(!slverr, $sformatf("%s: APB %s of %03h answered PSLVERR", name, pick(write, "write", "read"), addr));
  endtask

  // Let memory answer every held write from the edge after the given one
  task release_at(longint unsigned edge_);
    wait_edge(edge_);
    @(negedge env.mem.vif.clk);
    env.mem.hold_writes = 0;
  endtask

  task send_at(longint unsigned edge_, akg_axi_burst b);
    wait_edge(edge_);
    send(b);
  endtask

  function string pick(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  // Record the first edge after the given one that samples irq high
  task watch_irq(longint unsigned from, longint unsigned last);
    irq_high = 0;
    while (env.sys.cb.cycle < last) begin
      @(env.apb_monitor.vif.mon_cb);
      if (irq_high == 0 && env.apb_monitor.vif.mon_cb.cycle > from && env.apb_monitor.vif.mon_cb.irq === 1'b1)
        irq_high = env.apb_monitor.vif.mon_cb.cycle;
    end
  endtask

  // Stimuli

  function akg_axi_burst stimulus(akg_meet_kind_e kind);
    if (kind == MEET_HIT) return line_op(0, hit_line, -1, 0);
    next_bad += 40'h1040;
    return malformed(0, BAD_BURST_RSVD, next_bad);
  endfunction

  // Send a stimulus at a base edge and make one APB transfer sampled `offset` edges after the
  // burst's address edge. The distance actually reached is returned.
  task round(akg_axi_burst b, int offset, bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
             output bit [31:0] rdata, output int distance);
    longint unsigned base;
    longint unsigned done;
    base = env.sys.cb.cycle + 10;
    fork
      send_at(base, b);
      apb_at(longint'(base) + send_lead + offset, write, addr, wdata, strb, rdata, done);
    join
    env.axi.wait_done(b, 5000);
    distance = int'(longint'(done) - longint'(b.addr_cycle));
    idle(12);
  endtask

  // Measure how many edges a burst sent right after an edge takes to its address handshake
  task measure_send_lead();
    akg_axi_burst b;
    longint unsigned base;
    b = line_op(0, hit_line, -1, 0);
    base = env.sys.cb.cycle + 10;
    send_at(base, b);
    env.axi.wait_done(b, 5000);
    send_lead = int'(b.addr_cycle - base);
    idle(12);
    akg_report::info($sformatf("%s: address handshake %0d edges after the send", name, send_lead));
  endtask

  // Register state for each kind

  function bit [11:0] register_of(akg_meet_kind_e kind);
    case (kind)
      MEET_HIT: return AKG_SLC_CNT_HIT_OFFSET(0);
      MEET_COUNT: return ERR_COUNT0;
      MEET_CAPTURE, MEET_OVERFLOW: return ERR_STATUS;
      default: return IRQ_STATUS;
    endcase
  endfunction

  function bit [31:0] mask_of(akg_meet_kind_e kind);
    case (kind)
      MEET_HIT: return 32'hFFFF_FFFF;
      MEET_COUNT: return 32'hFFFF_0000;
      MEET_CAPTURE: return AKG_SLC_ERR_STATUS_VALID_MASK;
      MEET_OVERFLOW: return AKG_SLC_ERR_STATUS_OVERFLOW_MASK;
      default: return AKG_SLC_IRQ_ERROR_MASK;
    endcase
  endfunction

  // Leave the register as a round expects to find it
  task prepare(akg_meet_kind_e kind, bit calibrating);
    bit [31:0] value;
    case (kind)
      MEET_HIT, MEET_COUNT: begin
        reg_read(register_of(kind), value);
        if ((value & mask_of(kind)) == 0) run_one(stimulus(kind));
      end
      MEET_CAPTURE: begin
        reg_write(ERR_STATUS, AKG_SLC_ERR_STATUS_VALID_MASK);
        if (!calibrating) begin
          run_one(stimulus(kind));
          idle(8);
        end
      end
      MEET_OVERFLOW: begin
        reg_write(ERR_STATUS, AKG_SLC_ERR_STATUS_VALID_MASK);
        run_one(stimulus(kind));
        idle(8);
      end
      default: reg_write(IRQ_STATUS, AKG_SLC_IRQ_ERROR_MASK);
    endcase
  endtask

  // Find the edge, counted from the address handshake, at which the event updates the register.
  // Reads sampled at each distance show whether the update has been made.
  task calibrate(akg_meet_kind_e kind, output int update);
    akg_axi_burst b;
    bit [31:0] earlier;
    bit [31:0] later;
    int distance;
    int first_seen;
    int last_unseen;
    first_seen = 1000;
    last_unseen = -1000;
    for (int offset = 0; offset <= 14; offset++) begin
      prepare(kind, 1);
      reg_read(register_of(kind), earlier);
      b = stimulus(kind);
      round(b, offset, 0, register_of(kind), 0, 0, later, distance);
      if (((later ^ earlier) & mask_of(kind)) != 0) begin
        if (distance < first_seen) first_seen = distance;
      end else if (distance > last_unseen) last_unseen = distance;
    end
    update = first_seen - 2;
    expect_true(first_seen == last_unseen + 1,
                $sformatf("%s: %s: reads first show the event at distance %0d but miss it up to %0d", name,
                          kind.name(), first_seen, last_unseen));
    akg_report::info($sformatf("%s: %s: update %0d edges after the address handshake", name, kind.name(), update));
  endtask

  // Clear the register at each distance around the update and check what survives
  task sweep(akg_meet_kind_e kind, int update);
    akg_axi_burst b;
    bit [31:0] unused;
    bit [31:0] value;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] data;
    bit [3:0] strb;
    bit kept;
    int distance;
    bit seen[int];
    data = 32'hFFFF_FFFF;
    strb = 4'hF;
    if (kind == MEET_HIT || kind == MEET_COUNT) strb = 4'($urandom);
    if (kind == MEET_HIT || kind == MEET_COUNT) data = $urandom;
    if (kind == MEET_CAPTURE) data = AKG_SLC_ERR_STATUS_VALID_MASK;
    if (kind == MEET_IRQ) data = AKG_SLC_IRQ_ERROR_MASK;
    for (int offset = update - 4; offset <= update + 4; offset++) begin
      prepare(kind, 0);
      b = stimulus(kind);
      if (kind == MEET_IRQ) begin
        reg_write(IRQ_ENABLE_ADDR, AKG_SLC_IRQ_ERROR_MASK);
        fork
          watch_irq(env.sys.cb.cycle, env.sys.cb.cycle + 150);
          round(b, offset, 1, register_of(kind), data, strb, unused, distance);
        join
        reg_write(IRQ_ENABLE_ADDR, 0);
      end else round(b, offset, 1, register_of(kind), data, strb, unused, distance);
      seen[distance] = 1;
      kept = distance <= update;
      reg_read(register_of(kind), value);
      case (kind)
        MEET_HIT, MEET_COUNT:
          expect_true(value == (kept ? 32'h1 << (kind == MEET_COUNT ? 16 : 0) : 32'h0),
                      $sformatf("%s: %s cleared %0d edges after the address, event at %0d: reads %08h, expected the event %s",
                                name, kind.name(), distance, update, value, pick(kept, "counted once", "cleared")));
        MEET_CAPTURE: begin
          reg_read(ERR_ADDR_LO, addr_lo);
          reg_read(ERR_ADDR_HI, addr_hi);
          if (kept)
            expect_true(value == (AKG_SLC_ERR_STATUS_VALID_MASK | MALFORMED) && {addr_hi[7:0], addr_lo} == b.addr,
                        $sformatf("%s: VALID cleared %0d edges after the address, error at %0d: ERR_STATUS %08h ERR_ADDR %010h, expected the error captured in full at %010h",
                                  name, distance, update, value, {addr_hi[7:0], addr_lo}, b.addr));
          else
            expect_true(value == 0 && {addr_hi[7:0], addr_lo} == 0,
                        $sformatf("%s: VALID cleared %0d edges after the address, error at %0d: ERR_STATUS %08h ERR_ADDR %010h, expected an empty log",
                                  name, distance, update, value, {addr_hi[7:0], addr_lo}));
        end
        default: begin
          // The pin gives the edge of the cause in every round, one edge after IRQ_STATUS
          expect_true(irq_high != 0, $sformatf("%s: ERROR enabled but irq never rose", name));
          kept = distance <= int'(longint'(irq_high) - 2 - longint'(b.addr_cycle));
          expect_true(int'(longint'(irq_high) - 2 - longint'(b.addr_cycle)) == update,
                      $sformatf("%s: irq puts the cause at %0d edges after the address, IRQ_STATUS reads at %0d", name,
                                longint'(irq_high) - 2 - longint'(b.addr_cycle), update));
          expect_true(value[0] == kept,
                      $sformatf("%s: IRQ_STATUS.ERROR cleared %0d edges after the address, cause at %0d: reads %08h, expected %0d",
                                name, distance, update, value, kept));
        end
      endcase
    end
    expect_true(seen.exists(update) && seen.exists(update + 1),
                $sformatf("%s: %s: no round cleared at the edge of the event and the one after", name, kind.name()));
  endtask
endclass

// A clearing write in the cycle an event counts: HIT, ERR_COUNT, ERR_STATUS and IRQ_STATUS
class akg_test_clear_meets_event extends akg_meet_test;
  function new(akg_env env);
    super.new(env);
    name = "clear_meets_event";
  endfunction

  virtual task body();
    bit present;
    int update;
    int overflow_update;
    akg_meet_kind_e kinds[$];
    log_present(present);
    if (!present) return;
    hit_line = fresh_line(fresh_set());
    write_line(hit_line);
    read_line(hit_line);
    clear_log();
    reg_write(AKG_SLC_CNT_HIT_OFFSET(0), 0);
    measure_send_lead();

    // Counters restart from an event in the cycle of the clear
    kinds = '{MEET_HIT, MEET_COUNT, MEET_IRQ};
    foreach (kinds[i]) begin
      calibrate(kinds[i], update);
      sweep(kinds[i], update);
      akg_report::info($sformatf("%s: %s swept", name, kinds[i].name()));
    end

    // An error in the cycle of the VALID clear is captured after it
    calibrate(MEET_CAPTURE, update);
    calibrate(MEET_OVERFLOW, overflow_update);
    expect_true(update == overflow_update,
                $sformatf("%s: an error is captured %0d edges after its address but sets OVERFLOW after %0d", name,
                          update, overflow_update));
    sweep(MEET_CAPTURE, overflow_update);
    akg_report::info($sformatf("%s: MEET_CAPTURE swept", name));
    clear_log();
  endtask
endclass

// Failed-line table state, changed by inserts and clears at edges
typedef struct {
  bit [3:0] valid;
  bit [39:0] line[4];
  bit overflow;
  bit [39:0] drop;
} akg_flt_state_t;

// FLT_CLEAR writes that meet a line entering the table or dropped from it
class akg_test_flt_clear_meets_insert extends akg_meet_test;
  akg_flt_state_t table_;
  int insert_update;
  int drop_update;

  function new(akg_env env);
    super.new(env);
    name = "flt_clear_meets_insert";
  endfunction

  // Apply a clear and then the inserts of one edge, as the table does
  function void apply_clear(ref akg_flt_state_t state, input bit [8:0] bits);
    state.valid &= ~bits[3:0];
    for (int i = 0; i < 4; i++) if (bits[i]) state.line[i] = 0;
    if (bits[8]) begin
      state.overflow = 0;
      state.drop = 0;
    end
  endfunction

  function void apply_insert(ref akg_flt_state_t state, input bit [39:0] line);
    for (int i = 0; i < 4; i++) begin
      if (!state.valid[i]) begin
        state.valid[i] = 1;
        state.line[i] = line;
        return;
      end
    end
    if (!state.overflow) state.drop = line;
    state.overflow = 1;
  endfunction

  task read_table(output akg_flt_state_t state);
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] status;
    reg_read(FLT_STATUS, status);
    state.valid = status[3:0];
    state.overflow = status[8];
    for (int i = 0; i < 4; i++) begin
      reg_read(FLT_LINE0_LO + 12'(8 * i), lo);
      reg_read(FLT_LINE0_LO + 12'(8 * i) + 12'h4, hi);
      state.line[i] = {hi[7:0], lo};
    end
    reg_read(FLT_DROP_LO, lo);
    reg_read(FLT_DROP_HI, hi);
    state.drop = {hi[7:0], lo};
  endtask

  function string describe(akg_flt_state_t state);
    return $sformatf("entries %04b (%010h %010h %010h %010h) overflow %0d drop %010h", state.valid, state.line[0],
                     state.line[1], state.line[2], state.line[3], state.overflow, state.drop);
  endfunction

  task expect_table(akg_flt_state_t expected, string what);
    akg_flt_state_t state;
    read_table(state);
    expect_true(state == expected,
                $sformatf("%s: %s: table holds %s, expected %s", name, what, describe(state), describe(expected)));
    table_ = state;
  endtask

  // Dirty a fresh line that the next miss in its set evicts, and make memory refuse its write-backs.
  // Partition 0 allocates in group 0 only, whose bottom way a new line keeps.
  task failing_line(output bit [39:0] line);
    line = fresh_line(fresh_set());
    write_line(line);
    env.mem.b_error_line[line[39:6]] = RESP_SLVERR;
  endtask

  function int unsigned writes_to(bit [39:0] line);
    int unsigned count = 0;
    foreach (wback_line[i]) if (wback_line[i] == line[39:6]) count++;
    return count;
  endfunction

  function int unsigned refusals_of(bit [39:0] line);
    int unsigned count = 0;
    foreach (env.mem.write_errors[i]) if (env.mem.write_errors[i].line == line[39:6]) count++;
    return count;
  endfunction

  function longint unsigned last_refusal(bit [39:0] line);
    longint unsigned edge_ = 0;
    foreach (env.mem.write_errors[i]) if (env.mem.write_errors[i].line == line[39:6]) edge_ = env.mem.write_errors[i].cycle;
    return edge_;
  endfunction

  // Evict the lines, let memory refuse each first write-back, and hold the second ones
  task hold_second(bit [39:0] lines[$]);
    int unsigned waited;
    bit done;
    env.mem.hold_writes = 1;
    foreach (lines[i]) read_line(fresh_line(env.set_of(lines[i])));
    waited = 0;
    do begin
      idle(1);
      waited++;
      done = 1;
      foreach (lines[i]) if (writes_to(lines[i]) == 0) done = 0;
    end while (!done && waited < 2000);
    idle(40);
    env.mem.hold_writes = 0;
    do begin
      idle(1);
      waited++;
      done = 1;
      foreach (lines[i]) if (refusals_of(lines[i]) == 0) done = 0;
      if (done) env.mem.hold_writes = 1;
    end while (!done && waited < 4000);
    do begin
      idle(1);
      waited++;
      done = 1;
      foreach (lines[i]) if (writes_to(lines[i]) < 2) done = 0;
    end while (!done && waited < 6000);
    idle(60);
    expect_true(done, $sformatf("%s: write-backs of %p never reached memory twice", name, lines));
  endtask

  // Release the held write-backs and make one FLT transfer sampled `offset` edges after the
  // release edge plus two, where the first response is expected
  task release_round(int offset, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                     output longint unsigned done);
    longint unsigned base;
    base = env.sys.cb.cycle + 10;
    fork
      release_at(base);
      apb_at(longint'(base) + 2 + offset, write, addr, wdata, 4'hF, rdata, done);
    join
    idle(30);
  endtask

  // Find the edges after the second refusal at which an insert and a drop show in FLT_STATUS
  task calibrate_table(bit full, output int update);
    bit [39:0] line;
    bit [31:0] status;
    bit [31:0] earlier;
    longint unsigned done;
    int distance;
    int first_seen;
    int last_unseen;
    first_seen = 1000;
    last_unseen = -1000;
    for (int offset = 0; offset <= 12; offset++) begin
      failing_line(line);
      hold_second('{line});
      reg_read(FLT_STATUS, earlier);
      release_round(offset, 0, FLT_STATUS, 0, status, done);
      distance = int'(longint'(done) - longint'(last_refusal(line)));
      if (status != earlier) begin
        if (distance < first_seen) first_seen = distance;
      end else if (distance > last_unseen) last_unseen = distance;
      reg_write(FLT_CLEAR, full ? 32'h100 : 32'h0F);
    end
    update = first_seen - 2;
    expect_true(first_seen == last_unseen + 1,
                $sformatf("%s: reads first show the %s at distance %0d but miss it up to %0d", name,
                          pick(full, "drop", "insert"), first_seen, last_unseen));
    akg_report::info($sformatf("%s: %s %0d edges after the refusal", name, pick(full, "drop", "insert"), update));
  endtask

  // Fill the table with lines that fail
  task fill_table();
    bit [39:0] line;
    bit [31:0] status;
    reg_read(FLT_STATUS, status);
    while (status[3:0] != 4'hF) begin
      failing_line(line);
      fail_write_back(line);
      reg_read(FLT_STATUS, status);
    end
    read_table(table_);
  endtask

  // Clear one entry of a full table in the cycles around a new line's insert
  task entry_rounds();
    bit [39:0] line;
    bit [31:0] unused;
    longint unsigned done;
    longint unsigned insert_edge;
    int entry;
    bit seen[longint];
    akg_flt_state_t expected;
    for (int offset = insert_update - 3; offset <= insert_update + 3; offset++) begin
      fill_table();
      entry = $urandom_range(3);
      failing_line(line);
      hold_second('{line});
      release_round(offset, 1, FLT_CLEAR, 32'(1 << entry), unused, done);
      insert_edge = last_refusal(line) + insert_update;
      seen[longint'(done) - longint'(insert_edge)] = 1;
      expected = table_;
      if (done <= insert_edge) begin
        apply_clear(expected, 9'(1 << entry));
        apply_insert(expected, line_of(line));
      end else begin
        apply_insert(expected, line_of(line));
        apply_clear(expected, 9'(1 << entry));
      end
      expect_table(expected, $sformatf("entry %0d cleared %0d edges from the insert", entry,
                                       longint'(done) - longint'(insert_edge)));
      if (table_.overflow) reg_write(FLT_CLEAR, 32'h100);
    end
    expect_true(seen.exists(0) && seen.exists(1), $sformatf("%s: no entry clear met the insert or followed it by one edge", name));
  endtask

  // Clear the overflow in the cycles around the second of two drops
  task overflow_rounds();
    bit [39:0] lines[$];
    bit [39:0] line;
    bit [39:0] order[$];
    bit [31:0] unused;
    longint unsigned done;
    longint unsigned edges[$];
    bit seen[longint];
    akg_flt_state_t expected;
    for (int offset = drop_update - 2; offset <= drop_update + 4; offset++) begin
      fill_table();
      lines.delete();
      repeat (2) begin
        failing_line(line);
        lines.push_back(line);
      end
      hold_second(lines);
      release_round(offset, 1, FLT_CLEAR, 32'h100, unused, done);

      // Put the drops in the order memory answered
      edges.delete();
      order.delete();
      foreach (lines[i]) edges.push_back(last_refusal(lines[i]) + drop_update);
      if (edges[0] <= edges[1]) order = '{lines[0], lines[1]};
      else begin
        order = '{lines[1], lines[0]};
        edges = '{edges[1], edges[0]};
      end
      seen[longint'(done) - longint'(edges[1])] = 1;
      expected = table_;
      if (done <= edges[0]) apply_clear(expected, 9'h100);
      apply_insert(expected, line_of(order[0]));
      if (done > edges[0] && done <= edges[1]) apply_clear(expected, 9'h100);
      apply_insert(expected, line_of(order[1]));
      if (done > edges[1]) apply_clear(expected, 9'h100);
      expect_table(expected, $sformatf("overflow cleared %0d edges from the second drop (drops %0d edges apart)",
                                       longint'(done) - longint'(edges[1]), edges[1] - edges[0]));
      if (table_.overflow) reg_write(FLT_CLEAR, 32'h100);
    end
    expect_true(seen.exists(0) && seen.exists(1) && seen.exists(-1),
                $sformatf("%s: no overflow clear met the second drop or the edges beside it", name));
  endtask

  virtual task body();
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    env.mem.fixed_latency = 20;
    reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
    calibrate_table(0, insert_update);
    fill_table();
    calibrate_table(1, drop_update);
    entry_rounds();
    akg_report::info($sformatf("%s: entry clears swept", name));
    overflow_rounds();
    akg_report::info($sformatf("%s: overflow clears swept", name));
    reg_write(FLT_CLEAR, 32'h10F);
    clear_log();
  endtask
endclass

// Reads of a line around its entry into the failed-line table and around the clear of that entry
class akg_test_read_meets_failed_line extends akg_test_flt_clear_meets_insert;
  function new(akg_env env);
    super.new(env);
    name = "read_meets_failed_line";
  endfunction

  // Send one read of the line at each of `count` edges from the first, with its own ID
  task read_stream(bit [39:0] line, longint unsigned first, int unsigned count, ref akg_axi_burst reads[$]);
    akg_axi_burst b;
    reads.delete();
    for (int k = 0; k < count; k++) begin
      b = line_op(0, line, k, 0);
      reads.push_back(b);
    end
    for (int k = 0; k < count; k++) send_at(first + longint'(k), reads[k]);
    foreach (reads[k]) env.axi.wait_done(reads[k], 20000);
  endtask

  function bit refused_read(akg_axi_burst b);
    return b.rresp[0] != RESP_OKAY || b.rresp[1] != RESP_OKAY;
  endfunction

  // Reads must turn from one answer to the other once, in the order their addresses were taken,
  // and every beat of a read must carry the same answer
  function void check_turn(akg_axi_burst reads[$], bit from_refused, longint unsigned edge_, string what);
    akg_axi_burst sorted[$];
    bit turned;
    int unsigned before_count;
    sorted = reads;
    sorted.sort() with (item.addr_cycle);
    turned = 0;
    before_count = 0;
    foreach (sorted[k]) begin
      expect_true(sorted[k].rresp[0] == sorted[k].rresp[1] && sorted[k].rresp[0] != RESP_DECERR,
                  $sformatf("%s: %s: read %0d edges from the event answered %p", name, what,
                            longint'(sorted[k].addr_cycle) - longint'(edge_), sorted[k].rresp));
      if (refused_read(sorted[k]) != from_refused) turned = 1;
      else if (turned)
        akg_report::fail($sformatf("%s: %s: read %0d edges from the event answered %p after a later answer had turned",
                                   name, what, longint'(sorted[k].addr_cycle) - longint'(edge_), sorted[k].rresp));
      else before_count++;
    end
    akg_report::info($sformatf("%s: %s: %0d of %0d reads before the turn", name, what, before_count, sorted.size()));
  endfunction

  virtual task body();
    bit [39:0] line;
    akg_axi_burst reads[$];
    longint unsigned base;
    longint unsigned refusal;
    longint unsigned done;
    int unsigned fetched;
    int entry;
    bit [31:0] unused;
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    env.mem.fixed_latency = 20;
    reg_write(AKG_SLC_GMASK_OFFSET(0), 1);
    for (int round = 0; round < 4; round++) begin
      // Reads meet the second refusal of the line's write-back
      failing_line(line);
      hold_second('{line});
      fetched = fetches_of(line);
      env.scoreboard.any_read_error = 1;
      base = env.sys.cb.cycle + 12;
      fork
        release_at(base);
        read_stream(line, base - 8 + longint'(round), 20, reads);
      join
      refusal = last_refusal(line);
      expect_true(fetches_of(line) == fetched,
                  $sformatf("%s: round %0d: line %010h fetched while it left for the failed-line table", name, round, line));
      check_turn(reads, 0, refusal, $sformatf("round %0d insert", round));
      foreach (reads[k])
        if (reads[k].addr_cycle > refusal + 4)
          expect_true(refused_read(reads[k]),
                      $sformatf("%s: round %0d: read %0d edges after the second refusal answered %p, expected SLVERR",
                                name, round, reads[k].addr_cycle - refusal, reads[k].rresp));

      // Reads meet the clear of the line's entry
      read_table(table_);
      entry = -1;
      for (int i = 0; i < 4; i++) if (table_.valid[i] && table_.line[i] == line_of(line)) entry = i;
      expect_true(entry >= 0, $sformatf("%s: round %0d: line %010h is not in the table: %s", name, round, line,
                                        describe(table_)));
      if (entry < 0) continue;
      base = env.sys.cb.cycle + 12;
      fork
        apb_at(base + 8 + longint'(round), 1, FLT_CLEAR, 32'(1 << entry), 4'hF, unused, done);
        read_stream(line, base, 20, reads);
      join
      check_turn(reads, 1, done, $sformatf("round %0d clear", round));
      foreach (reads[k]) begin
        if (reads[k].addr_cycle + 3 <= done)
          expect_true(refused_read(reads[k]),
                      $sformatf("%s: round %0d: read %0d edges before the clear answered %p, expected SLVERR", name, round,
                                done - reads[k].addr_cycle, reads[k].rresp));
        if (reads[k].addr_cycle >= done + 6)
          expect_true(!refused_read(reads[k]),
                      $sformatf("%s: round %0d: read %0d edges after the clear answered %p, expected OKAY", name, round,
                                reads[k].addr_cycle - done, reads[k].rresp));
      end
      expect_true(fetches_of(line) == fetched + 1,
                  $sformatf("%s: round %0d: line %010h fetched %0d times after the clear, expected once", name, round, line,
                            fetches_of(line) - fetched));
      env.scoreboard.any_read_error = 0;
    end
    clear_log();
  endtask
endclass

// Errors of two sources that reach the log in the same cycle
class akg_test_errors_meet extends akg_meet_test;
  int fill_update;
  int malformed_update;

  function new(akg_env env);
    super.new(env);
    name = "errors_meet";
  endfunction

  // Let memory answer every held read from the edge after the given one
  task release_reads_at(longint unsigned edge_);
    wait_edge(edge_);
    @(negedge env.mem.vif.clk);
    env.mem.hold_reads = 0;
  endtask

  // Miss on a fresh line whose fetch memory refuses, and hold the answer
  task held_fill(output bit [39:0] line, output akg_axi_burst b);
    int unsigned fetched;
    line = fresh_line(fresh_set());
    env.mem.r_error_line[line[39:6]] = RESP_SLVERR;
    env.mem.hold_reads = 1;
    fetched = fetches_of(line);
    b = line_op(0, line, -1, 0);
    send(b);
    while (fetches_of(line) == fetched) idle(1);
    idle(30);
  endtask

  function longint unsigned refused_fetch(bit [39:0] line);
    longint unsigned edge_ = 0;
    foreach (env.mem.fetch_errors[i]) if (env.mem.fetch_errors[i].line == line[39:6]) edge_ = env.mem.fetch_errors[i].cycle;
    return edge_;
  endfunction

  // Find the edge after the refused beat at which the capture updates
  task calibrate_fill();
    bit [39:0] line;
    akg_axi_burst b;
    bit [31:0] status;
    longint unsigned base;
    longint unsigned done;
    int distance;
    int first_seen;
    int last_unseen;
    first_seen = 1000;
    last_unseen = -1000;
    for (int offset = -2; offset <= 14; offset++) begin
      reg_write(ERR_STATUS, AKG_SLC_ERR_STATUS_VALID_MASK);
      held_fill(line, b);
      base = env.sys.cb.cycle + 10;
      fork
        release_reads_at(base);
        apb_at(longint'(base) + 2 + offset, 0, ERR_STATUS, 0, 0, status, done);
      join
      env.axi.wait_done(b, 5000);
      distance = int'(longint'(done) - longint'(refused_fetch(line)));
      akg_report::debug($sformatf("%s: release at %0d, refused beat at %0d, read at %0d", name, base,
                                  refused_fetch(line), done));
      if (status[8]) begin
        if (distance < first_seen) first_seen = distance;
      end else if (distance > last_unseen) last_unseen = distance;
      idle(10);
    end
    fill_update = first_seen - 2;
    expect_true(first_seen == last_unseen + 1,
                $sformatf("%s: reads first show the fill error at distance %0d but miss it up to %0d", name, first_seen,
                          last_unseen));
    akg_report::info($sformatf("%s: a refused fetch is captured %0d edges after its first beat", name, fill_update));
  endtask

  virtual task body();
    bit [39:0] line;
    akg_axi_burst fill;
    akg_axi_burst bad;
    bit [31:0] status;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    bit [31:0] count;
    longint unsigned base;
    longint unsigned fill_edge;
    longint unsigned bad_edge;
    int distance;
    bit seen[int];
    bit present;
    log_present(present);
    if (!present) return;
    watch_memory();
    env.mem.fixed_latency = 20;
    hit_line = fresh_line(fresh_set());
    write_line(hit_line);
    clear_log();
    measure_send_lead();
    calibrate(MEET_CAPTURE, malformed_update);
    calibrate_fill();

    // A malformed read (source 0) and a refused fetch (source 7) reach the log around one cycle
    for (int offset = -3; offset <= 3; offset++) begin
      clear_log();
      held_fill(line, fill);
      bad = stimulus(MEET_CAPTURE);
      base = env.sys.cb.cycle + 10;
      fork
        release_reads_at(base);
        send_at(longint'(base) + 2 + fill_update - malformed_update - send_lead + offset, bad);
      join
      env.axi.wait_done(fill, 5000);
      env.axi.wait_done(bad, 5000);
      idle(10);
      fill_edge = refused_fetch(line) + longint'(fill_update);
      bad_edge = bad.addr_cycle + longint'(malformed_update);
      distance = int'(longint'(bad_edge) - longint'(fill_edge));
      seen[distance] = 1;
      reg_read(ERR_STATUS, status);
      reg_read(ERR_ADDR_LO, addr_lo);
      reg_read(ERR_ADDR_HI, addr_hi);
      reg_read(ERR_COUNT0, count);
      if (distance <= 0)
        expect_true(status == (AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_STATUS_OVERFLOW_MASK | MALFORMED) &&
                    {addr_hi[7:0], addr_lo} == bad.addr,
                    $sformatf("%s: malformed read %0d edges from the fill error: ERR_STATUS %08h ERR_ADDR %010h, expected MALFORMED at %010h with OVERFLOW",
                              name, distance, status, {addr_hi[7:0], addr_lo}, bad.addr));
      else
        expect_true(status == (AKG_SLC_ERR_STATUS_VALID_MASK | AKG_SLC_ERR_STATUS_OVERFLOW_MASK | FILL) &&
                    {addr_hi[7:0], addr_lo} == line_of(line),
                    $sformatf("%s: malformed read %0d edges from the fill error: ERR_STATUS %08h ERR_ADDR %010h, expected FILL at %010h with OVERFLOW",
                              name, distance, status, {addr_hi[7:0], addr_lo}, line_of(line)));
      expect_true(count == 32'h0001_0000, $sformatf("%s: ERR_COUNT0 %08h, expected one MALFORMED", name, count));
      reg_read(ERR_COUNT0 + 12'h4, count);
      expect_true(count == 32'h0000_0001, $sformatf("%s: ERR_COUNT1 %08h, expected one FILL", name, count));
      env.mem.r_error_line.delete(line[39:6]);
    end
    expect_true(seen.exists(0) && seen.exists(1) && seen.exists(-1),
                $sformatf("%s: the two errors never reached the log in one cycle and the cycles beside it", name));
    clear_log();
  endtask
endclass

// Writes that land around the patrol scrubber's read of a row with a single-bit error
class akg_test_scrub_meets_write extends akg_meet_test;
  function new(akg_env env);
    super.new(env);
    name = "scrub_meets_write";
  endfunction

  task row_of(bit [39:0] addr, output int row);
    int way;
    find_way(addr, way);
    row = way < 0 ? -1 : int'(env.set_of(addr) * env.ways) + way;
  endtask

  // Wait until the row holds the given value again, and return the edge
  task wait_row(akg_ram_access bank, int row, bit [AKG_RAM_MAX_W-1:0] value, longint unsigned limit,
                output longint unsigned edge_);
    bit [AKG_RAM_MAX_W-1:0] now;
    longint unsigned start;
    start = env.sys.cb.cycle;
    edge_ = 0;
    forever begin
      peek_row(bank, row, now);
      if (now == value) break;
      if (env.sys.cb.cycle - start > limit) return;
      @(env.sys.cb);
    end
    edge_ = env.sys.cb.cycle;
  endtask

  // Record whether the scrubber's rewrite or the write changed each flipped row first
  int scrub_first[int];
  semaphore bank_port = new(1);

  // The probe serves one access at a time, so every process peeks through here
  task peek_row(akg_ram_access bank, int row, output bit [AKG_RAM_MAX_W-1:0] value);
    bank_port.get();
    bank.peek(row, value);
    bank_port.put();
  endtask

  task watch_rows(akg_ram_access bank, int rows[$], bit [AKG_RAM_MAX_W-1:0] originals[$]);
    bit [AKG_RAM_MAX_W-1:0] flipped[$];
    bit [AKG_RAM_MAX_W-1:0] now;
    foreach (rows[i]) begin
      peek_row(bank, rows[i], now);
      flipped.push_back(now);
    end
    repeat (40000) begin
      @(env.sys.cb);
      foreach (rows[i]) begin
        if (scrub_first.exists(i)) continue;
        peek_row(bank, rows[i], now);
        if (now != flipped[i]) scrub_first[i] = now == originals[i];
      end
      if (scrub_first.size() == rows.size()) return;
    end
  endtask

  virtual task body();
    int unsigned pairs;
    int unsigned pair_sets;
    int unsigned first_set;
    bit [39:0] anchors[$];
    bit [39:0] targets[$];
    int anchor_rows[$];
    int target_rows[$];
    bit [AKG_RAM_MAX_W-1:0] anchor_values[$];
    bit [AKG_RAM_MAX_W-1:0] target_values[$];
    bit [AKG_RAM_MAX_W-1:0] value;
    int unsigned scrubbed;
    int last_written;
    bit [511:0] line;
    longint unsigned fixed_edge;
    int offset;
    int row;
    int unsigned counts[16];
    akg_ram_access bank;
    akg_axi_burst b;
    akg_axi_burst writes[$];
    bit present;
    log_present(present);
    if (!present) return;
    bank = ram(bank_ram(0));
    if (bank == null) return;

    // Pairs of dirty lines 64 rows apart: an anchor that tells where the scrubber is, and a
    // target 32 rows behind it whose row the write meets
    pairs = 51;
    pair_sets = 64 / env.ways;
    first_set = 16;
    for (int i = 0; i < pairs; i++) begin
      anchors.push_back(env.line_addr(500, first_set + i * pair_sets));
      targets.push_back(env.line_addr(500, first_set + i * pair_sets + pair_sets / 2));
      write_line(anchors[i]);
      write_line(targets[i]);
    end
    env.drain();
    foreach (anchors[i]) begin
      row_of(anchors[i], row);
      anchor_rows.push_back(row);
      row_of(targets[i], row);
      target_rows.push_back(row);
      if (anchor_rows[i] < 0 || target_rows[i] < 0) return;
      bank.peek(anchor_rows[i], value);
      anchor_values.push_back(value);
      bank.peek(target_rows[i], value);
      target_values.push_back(value);
    end
    clear_log();

    // Find the scrubber at the first anchor, then put a single-bit error in every other row ahead
    flip_word(bank_ram(0), anchor_rows[0], $urandom_range(3), 1, "first anchor");
    wait_row(bank, anchor_rows[0], anchor_values[0], 4 * env.sets * env.ways + 2000, fixed_edge);
    expect_true(fixed_edge != 0, $sformatf("%s: the scrubber never rewrote the first anchor", name));
    if (fixed_edge == 0) return;
    bank_port.get();
    for (int i = 0; i < pairs; i++) begin
      if (i > 0) flip_word(bank_ram(0), anchor_rows[i], $urandom_range(3), 1, $sformatf("anchor %0d", i));
      flip_word(bank_ram(0), target_rows[i], $urandom_range(3), 1, $sformatf("target %0d", i));
    end
    bank_port.put();
    fork
      watch_rows(bank, target_rows, target_values);
    join_none

    // Write each target at its own distance from the scrubber's expected visit
    for (int i = 0; i < pairs; i++) begin
      if (i > 0) begin
        wait_row(bank, anchor_rows[i], anchor_values[i], 4000, fixed_edge);
        expect_true(fixed_edge != 0, $sformatf("%s: the scrubber never rewrote anchor %0d", name, i));
        if (fixed_edge == 0) break;
      end
      offset = i - 40;
      wait_edge(longint'(fixed_edge) + 4 * (target_rows[i] - anchor_rows[i]) + offset);
      if (i % 2 == 0) b = make(1, targets[i] + 40'(8 * $urandom_range(3)), 0, 3, BURST_INCR, -1, 0);
      else b = make(1, targets[i], 0, 5, BURST_INCR, -1, 0);
      note_write(b);
      send(b);
      writes.push_back(b);
    end
    foreach (writes[i]) env.axi.wait_done(writes[i], 5000);
    env.drain();
    idle(200);

    // Every target row must hold its write, never the scrubber's corrected copy of the old data
    foreach (targets[i]) begin
      peek_row(bank, target_rows[i], value);
      line = expected_line(targets[i]);
      for (int w = 0; w < 4; w++)
        expect_true(value[72*w+:64] == line[64*w+:64],
                    $sformatf("%s: target %0d (%010h) written %0d edges from the scrubber's visit: word %0d of its row holds %016h, expected %016h",
                              name, i, targets[i], i - 40, w, value[72*w+:64], line[64*w+:64]));
    end
    read_counts(counts);
    expect_true(counts[DATA_UE] == 0 && counts[DATA_CE] >= pairs && counts[DATA_CE] <= 2 * pairs,
                $sformatf("%s: DATA_CE counted %0d and DATA_UE %0d for %0d anchors and %0d targets", name, counts[DATA_CE],
                          counts[DATA_UE], pairs, pairs));
    akg_report::info($sformatf("%s: %0d single-bit errors corrected, %0d of them in the targets", name, counts[DATA_CE],
                               counts[DATA_CE] - pairs));

    // The sweep must cross from writes that land first to rewrites that land first
    scrubbed = 0;
    last_written = -1000;
    foreach (scrub_first[i]) begin
      if (scrub_first[i]) scrubbed++;
      else last_written = i - 40;
    end
    akg_report::info($sformatf("%s: the scrubber's rewrite came first in %0d of %0d targets, the last write first at distance %0d",
                               name, scrubbed, scrub_first.size(), last_written));
    expect_true(scrub_first.size() == pairs && scrubbed > 0 && scrubbed < pairs,
                $sformatf("%s: the writes never crossed the scrubber's rewrite", name));
    foreach (targets[i]) check_line(targets[i], $sformatf("%s target %0d", name, i));
    clear_log();
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_meet_test(string name, akg_env env);
  akg_test_clear_meets_event clear_meets_event;
  akg_test_flt_clear_meets_insert flt_clear_meets_insert;
  akg_test_read_meets_failed_line read_meets_failed_line;
  akg_test_errors_meet errors_meet;
  akg_test_scrub_meets_write scrub_meets_write;
  case (name)
    "clear_meets_event": begin clear_meets_event = new(env); return clear_meets_event; end
    "flt_clear_meets_insert": begin flt_clear_meets_insert = new(env); return flt_clear_meets_insert; end
    "read_meets_failed_line": begin read_meets_failed_line = new(env); return read_meets_failed_line; end
    "errors_meet": begin errors_meet = new(env); return errors_meet; end
    "scrub_meets_write": begin scrub_meets_write = new(env); return scrub_meets_write; end
    default: return null;
  endcase
endfunction
