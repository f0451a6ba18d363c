// Maintenance step responder, model and tests

  typedef struct packed {
    bit [1:0] op;
    bit [SET_W-1:0] set;
    bit [WAYS-1:0] ways;
    bit range;
    bit [33:0] lo;
    bit [33:0] hi;
  } step_t;

  typedef enum {
    RESP_QUIET,
    RESP_SIMPLE,
    RESP_RANDOM,
    RESP_GREEDY
  } resp_mode_t;

  localparam [33:0] LAST_LINE = {34{1'b1}};

  resp_mode_t responder_mode;
  step_t steps[$];
  step_t cur_step;
  bit command_busy;
  bit command_empty;
  bit [1:0] command_part;
  bit step_repeat;
  bit step_waited;
  bit claim_model;
  bit [MSHRS-1:0] ms_pending;
  bit [WBUFS-1:0] wb_pending;
  bit [WBUFS-1:0] wb_freed_model;
  int end_phase;
  int unsigned command_start_cyc;
  int steps_granted;
  int repeats;
  int mshr_waits;
  int drains;
  int idle_gap;
  bit maint_done_model;
  bit [2:0] irq_status_model;
  bit done_pending;
  int unsigned done_due;
  bit [WAYS-1:0] granted_ways;
  bit [WBUFS-1:0] wb_taken_again;
  int unsigned init_end_cyc;
  int ways_dropped;
  int wb_reused;

  // Pick one set bit of a way mask at random, or the lowest
  function automatic int pick_way(bit [WAYS-1:0] ways, bit lowest);
    int found[$];
    for (int w = 0; w < WAYS; w++) if (ways[w]) found.push_back(w);
    if (found.size() == 0) return -1;
    return lowest ? found[0] : found[$urandom%found.size()];
  endfunction

  // Expected steps of a command that is accepted now
  task automatic command_started(bit [31:0] data);
    bit [1:0] op;
    bit [1:0] scope;
    bit [33:0] base;
    bit [34:0] high;
    step_t s;
    op = data[1:0];
    scope = data[3:2];
    command_part = data[5:4];
    base = {base_hi_model[7:0], base_lo_model[31:6]};
    steps.delete();
    step_repeat = 0;
    command_busy = 1;
    command_start_cyc = cyc;
    command_empty = op == 0 || (scope == 0 && lines_model == 0);
    if (command_empty) return;
    s.op = op;
    case (scope)
      0: begin
        s.ways  = '1;
        s.range = 1;
        if (lines_model < SETS) begin
          for (int i = 0; i < lines_model; i++) begin
            s.lo  = base + i;
            s.hi  = s.lo;
            s.set = s.lo[SET_W-1:0];
            steps.push_back(s);
            if (s.lo == LAST_LINE) break;
          end
        end else begin
          high = {1'b0, base} + lines_model - 1;
          s.lo = base;
          s.hi = high[34] ? LAST_LINE : high[33:0];
          for (int i = 0; i < SETS; i++) begin
            s.set = i;
            steps.push_back(s);
          end
        end
      end
      1: begin
        s.range = 0;
        s.set = setway_model[SET_W-1:0];
        s.ways = 0;
        s.ways[setway_model[16+:WAY_W]] = 1;
        steps.push_back(s);
      end
      default: begin
        s.range = 0;
        for (int w = 0; w < WAYS; w++) s.ways[w] = mask_model[command_part][w/4];
        for (int i = 0; i < SETS; i++) begin
          s.set = i;
          steps.push_back(s);
        end
      end
    endcase
  endtask

  // Tag pipe side of the step handshake
  always @(negedge clk) begin
    bit [MSHRS-1:0] ms;
    int r;
    int way;
    if (responder_mode == RESP_QUIET) begin
      mt_ready = 0;
      mt_done_valid = 0;
      fill_cmt_valid = 0;
      wb_busy = 0;
      wb_free_pulse = 0;
      wb_taken_again = 0;
    end else begin
      mt_ready = mt_valid && (responder_mode == RESP_SIMPLE || $urandom % 3 != 0);
      mt_done_valid = done_pending && cyc == done_due;
      mt_done_acted = 0;
      mt_done_more = 0;
      mt_done_wback = 0;
      mt_done_wait_wb = 0;
      mt_done_way = $urandom;
      mt_done_ms = 0;
      if (mt_done_valid && responder_mode == RESP_RANDOM && repeats < 6) begin
        r = $urandom % 100;
        way = pick_way(granted_ways, 0);
        if (r < 10) begin
          mt_done_wait_wb = 1;
        end else if (way >= 0) begin
          mt_done_acted = $urandom % 2;
          mt_done_more  = $urandom % 4 == 0;
          mt_done_wback = mt_done_acted && $urandom % 2;
          if (mt_done_acted) mt_done_way = way;
        end
        if ($urandom % 7 == 0) begin
          ms = 0;
          repeat (1 + $urandom % 3) ms[$urandom%MSHRS] = 1;
          mt_done_ms = ms;
        end
      end

      // Act on the lowest way every time and always find another, as writes that dirty each
      // cleaned way again would
      if (mt_done_valid && responder_mode == RESP_GREEDY) begin
        way = pick_way(granted_ways, 1);
        if (way >= 0) begin
          mt_done_acted = 1;
          mt_done_more = 1;
          mt_done_way = way;
          mt_done_wback = cur_step.op != 2;
        end
      end
      fill_cmt_valid = 0;
      if (responder_mode == RESP_RANDOM && $urandom % 3 == 0) begin
        fill_cmt_valid = 1;
        fill_cmt_idx   = $urandom;
        if (ms_pending != 0 && $urandom % 2)
          for (int i = 0; i < MSHRS; i++) if (ms_pending[i] && $urandom % 2) fill_cmt_idx = i;
        if (mt_done_ms != 0 && $urandom % 4 == 0)
          for (int i = 0; i < MSHRS; i++) if (mt_done_ms[i]) fill_cmt_idx = i;
      end

      // Occupy and free write-back entries, some freed and taken again in one cycle
      if (responder_mode != RESP_SIMPLE) begin
        for (int i = 0; i < WBUFS; i++) begin
          if (wb_free_pulse[i] && !wb_taken_again[i]) wb_busy[i] = 0;
          wb_free_pulse[i]  = 0;
          wb_taken_again[i] = 0;
          if (wb_busy[i]) begin
            if ($urandom % 5 == 0) begin
              wb_free_pulse[i]  = 1;
              wb_taken_again[i] = $urandom % 3 == 0;
              if (wb_taken_again[i]) wb_reused++;
            end
          end else if ($urandom % 10 == 0) begin
            wb_busy[i] = 1;
          end
        end
      end else begin
        wb_busy = 0;
        wb_free_pulse = 0;
        wb_taken_again = 0;
      end
    end
  end

  // Step model and checks
  always @(posedge clk) begin
    bit [MSHRS-1:0] freed;
    step_t got;
    if (!rst_n) begin
      done_pending <= 0;
      claim_model = 0;
    end else begin
      freed = fill_cmt_valid ? MSHRS'(1) << fill_cmt_idx : '0;
      if (!init_done) init_end_cyc = cyc;
      got = {mt_op, mt_set, mt_ways, mt_range, mt_lo, mt_hi};

      if (mt_wb_claim !== claim_model) note_fail($sformatf("rg_mt_wb_claim %0b", mt_wb_claim));
      if (mt_valid && ms_pending != 0) note_fail("step offered while MSHRs are awaited");
      if (mt_valid && !init_done) note_fail("step offered during initialization");

      // A due step is offered within two cycles
      if (command_busy && !command_empty && init_done && cyc >= command_start_cyc + 3 &&
          end_phase == 0 && ms_pending == 0 &&
          !done_pending && !mt_valid && (step_repeat || steps.size() > 0))
        idle_gap++;
      else idle_gap = 0;
      if (idle_gap == 3) note_fail("no step offered while one is due");
      ms_pending &= ~freed;

      // Completion
      // The engine takes the busy entries at the snapshot and applies each free pulse a cycle
      // after it, so an entry freed in the snapshot cycle still holds the command for a cycle.
      case (end_phase)
        1: begin
          wb_pending = wb_busy;
          end_phase  = wb_pending == 0 ? 3 : 2;
          if (wb_pending != 0) drains++;
        end
        2: begin
          wb_pending &= ~wb_freed_model;
          if (wb_pending == 0) end_phase = 3;
        end
        3: begin
          if (u_dut.maint_done !== 1'b1) note_fail("command did not complete when due");
          end_phase = 0;
          command_busy = 0;
          maint_done_model = 1;
          irq_status_model[IRQ_MAINT_DONE] = 1;
        end
        default: begin
          if (u_dut.maint_done === 1'b1) begin
            if (command_busy && command_empty && init_done &&
                cyc - (command_start_cyc > init_end_cyc ? command_start_cyc : init_end_cyc) <= 8)
            begin
              command_busy = 0;
              maint_done_model = 1;
              irq_status_model[IRQ_MAINT_DONE] = 1;
            end else begin
              note_fail("command completed early or without a command");
            end
          end
        end
      endcase
      if (end_phase != 3 && end_phase != 0 && u_dut.maint_done === 1'b1)
        note_fail("command completed before its write-backs");
      wb_freed_model = wb_free_pulse;

      // Grant
      if (mt_valid && mt_ready) begin
        if (!command_busy || command_empty) begin
          note_fail("step outside a command");
        end else if (!step_repeat && steps.size() == 0) begin
          note_fail("step beyond the last");
        end else begin
          if (!step_repeat) begin
            cur_step = steps.pop_front();
            step_waited = 0;
            repeats = 0;
          end else begin
            repeats++;
            if (repeats > WAYS) note_fail("step issued more often than it has ways");
          end
          granted_ways = got.ways;
          if (got.op !== cur_step.op || got.set !== cur_step.set || got.ways !== cur_step.ways ||
              got.range !== cur_step.range ||
              (cur_step.range && (got.lo !== cur_step.lo || got.hi !== cur_step.hi)))
            note_fail($sformatf(
                      "step op %0d set %0h ways %0h range %0b %0h..%0h, expected op %0d set %0h ways %0h range %0b %0h..%0h",
                      got.op,
                      got.set,
                      got.ways,
                      got.range,
                      got.lo,
                      got.hi,
                      cur_step.op,
                      cur_step.set,
                      cur_step.ways,
                      cur_step.range,
                      cur_step.lo,
                      cur_step.hi
                      ));
          step_repeat = 0;
          steps_granted++;
        end
        done_pending <= 1;
        done_due <= cyc + 4;
      end

      // Result
      if (mt_done_valid) begin
        done_pending <= 0;
        if (mt_done_wback) counter_model[command_part][WBACK]++;
        if (mt_done_acted) begin
          cur_step.ways[mt_done_way] = 0;
          ways_dropped++;
        end
        claim_model = mt_done_wait_wb;
        if (mt_done_wait_wb || (mt_done_acted && mt_done_more)) begin
          step_repeat = 1;
        end else if (!step_waited && mt_done_ms != 0) begin
          step_waited = 1;
          step_repeat = 1;
          ms_pending  = mt_done_ms & ~freed;
          mshr_waits++;
        end else if (steps.size() == 0) begin
          end_phase = 1;
        end
      end
    end
  end

  // Wait for the running command to end
  task automatic wait_command(string what, int limit = 60000);
    int n;
    n = 0;
    while (command_busy && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (command_busy) begin
      note_fail($sformatf("%s: command still busy after %0d cycles", what, n));
      command_busy = 0;
    end
    repeat (3) @(negedge clk);
    if (steps.size() != 0) note_fail($sformatf("%s: %0d steps never issued", what, steps.size()));
    if (u_dut.maint_busy !== 1'b0) note_fail($sformatf("%s: BUSY still set", what));
  endtask

  task automatic start_range(bit [33:0] base, bit [31:0] lines, bit [1:0] op, bit [1:0] part);
    write(OFF_MAINT_BASE_LO, {base[25:0], 6'd0}, 4'hF);
    write(OFF_MAINT_BASE_HI, base[33:26], 4'hF);
    write(OFF_MAINT_LINES, lines, 4'hF);
    write(OFF_MAINT_CMD, {26'd0, part, 2'd0, op}, 4'h1);
  endtask

  task automatic start_setway(int set, int way, bit [1:0] op, bit [1:0] part);
    write(OFF_MAINT_SETWAY, {8'd0, 8'(way), 16'(set)}, 4'hF);
    write(OFF_MAINT_CMD, {26'd0, part, 2'd1, op}, 4'h1);
  endtask

  task automatic start_part(bit [1:0] part, bit [1:0] op);
    write(OFF_MAINT_CMD, {26'd0, part, 2'd2, op}, 4'h1);
  endtask

  // Check DONE and the counters after a command, then clear DONE
  task automatic check_after(string what);
    $display("[%s] %s: %0d steps granted, %0d ways dropped, %0d MSHR waits, %0d write-back drains, %0d entries taken again",
             NAME, what, steps_granted, ways_dropped, mshr_waits, drains, wb_reused);
    check_read(OFF_MAINT_STATUS);
    check_read(OFF_IRQ_STATUS);
    check_counters();
    write(OFF_MAINT_STATUS, 32'h2, 4'h1);
    maint_done_model = 0;
    check_read(OFF_MAINT_STATUS);
    finish(what);
  endtask

  task automatic test_maint();
    bit [31:0] got;
    bit err;
    int granted;

    // Refused commands
    responder_mode = RESP_SIMPLE;
    write(OFF_MAINT_CMD, 32'h0000_000D, 4'h1);
    if (PARTS < 4) write(OFF_MAINT_CMD, 32'h0000_0031, 4'hF);
    write(OFF_MAINT_SETWAY, SETS, 4'hF);
    write(OFF_MAINT_CMD, 32'h0000_0005, 4'h1);
    write(OFF_MAINT_SETWAY, {8'd0, 8'(WAYS), 16'd0}, 4'hF);
    write(OFF_MAINT_CMD, 32'h0000_0006, 4'h1);
    write(OFF_MAINT_SETWAY, {8'd0, 8'(WAYS - 1), 16'(SETS - 1)}, 4'hF);
    write(OFF_MAINT_CMD, 32'h0000_0005, 4'h2);
    check_read(OFF_MAINT_CMD);
    check_read(OFF_MAINT_STATUS);
    if (command_busy) note_fail("refused command started");
    finish("maint_refused");

    // Commands that do nothing
    write(OFF_IRQ_ENABLE, 32'h2, 4'h1);
    write(OFF_MAINT_CMD, 32'h0000_0000, 4'h1);
    wait_command("op_none");
    if (irq !== 1'b1) note_fail("irq low after a command completed");
    write(OFF_IRQ_STATUS, 32'h2, 4'h1);
    irq_status_model[IRQ_MAINT_DONE] = 0;
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) note_fail("irq high after its cause was cleared");
    write(OFF_IRQ_ENABLE, 32'h0, 4'h1);
    write(OFF_MAINT_CMD, 32'h0000_0008, 4'h1);
    wait_command("op_none_part");
    start_range(34'h123, 0, 3, 0);
    wait_command("no_lines");
    check_after("maint_empty");

    // One command of each scope with quiet results
    start_range(34'h3_0000_0FFE, 5, 1, PARTS - 1);
    wait_command("range_lines");
    start_setway(SETS - 1, WAYS - 1, 2, 0);
    wait_command("setway");
    write(OFF_GMASK + 4 * (PARTS - 1), 32'h5, 4'h1);
    start_part(PARTS - 1, 3);
    wait_command("partition");
    start_range(34'h2_0000_0010, SETS + 7, 1, 0);
    wait_command("range_sets");

    // Ranges whose line or end carries between the halves of the adders
    start_range(34'h1_0001_FFFD, 6, 2, 0);
    wait_command("range_lines_carry");
    start_range(34'h0_0001_FFFF, SETS + 1, 3, 0);
    wait_command("range_sets_carry");
    check_after("maint_scopes");

    // Random results, waits and write-back entries
    responder_mode = RESP_RANDOM;
    for (int i = 0; i < 6; i++) begin
      start_range($urandom, 1 + $urandom % 40, 1 + $urandom % 3, $urandom % PARTS);
      wait_command("random_range");
      start_setway($urandom % SETS, $urandom % WAYS, 1 + $urandom % 3, $urandom % PARTS);
      wait_command("random_setway");
    end
    start_range(LAST_LINE - 2, 10, 1, 0);
    wait_command("range_top");
    start_range(LAST_LINE - 100, 32'hFFFF_FFFF, 3, PARTS - 1);
    wait_command("range_clipped");
    write(OFF_GMASK, 32'h3, 4'h1);
    start_part(0, 2);

    // A new mask, a busy write and new range registers leave the running command alone
    granted = steps_granted;
    while (steps_granted < granted + 3) @(negedge clk);
    write(OFF_GMASK, 32'hC, 4'h1);
    write(OFF_MAINT_LINES, 32'h7, 4'hF);
    write(OFF_MAINT_CMD, 32'h0000_0001, 4'h1);
    check_read(OFF_MAINT_STATUS);

    // Front events share the counters with the command's write-backs
    fork
      drive_counters(4000, 60);
      wait_command("partition_random");
    join
    check_after("maint_random");

    // Every step acts on each of its ways at most once, however often a way qualifies again
    responder_mode = RESP_GREEDY;
    start_range(34'h2_0000_0100, 5, 1, PARTS - 1);
    wait_command("greedy_range");
    start_range(34'h0_0000_0FFE, 3, 3, 0);
    wait_command("greedy_range_invalidate");
    start_setway($urandom % SETS, $urandom % WAYS, 1, 0);
    wait_command("greedy_setway");
    check_after("maint_greedy");

    // A command written during initialization waits for its end
    responder_mode = RESP_RANDOM;
    init_done = 0;
    start_range(34'h40, 4, 1, 0);
    repeat (30) @(negedge clk);
    check_read(OFF_MAINT_STATUS);
    if (steps.size() != 4) note_fail("steps issued during initialization");
    init_done = 1;
    wait_command("during_init");

    // The mask and registers are taken at the write, not when initialization ends
    init_done = 0;
    write(OFF_GMASK + 4 * (PARTS - 1), 32'h1, 4'h1);
    start_part(PARTS - 1, 1);
    write(OFF_GMASK + 4 * (PARTS - 1), 32'h2, 4'h1);
    write(OFF_MAINT_LINES, 32'h0, 4'hF);
    repeat (20) @(negedge clk);
    init_done = 1;
    wait_command("part_during_init");

    // Commands that do nothing complete only once initialization has ended
    init_done = 0;
    write(OFF_MAINT_CMD, 32'h0000_0000, 4'h1);
    repeat (20) @(negedge clk);
    check_read(OFF_MAINT_STATUS);
    init_done = 1;
    wait_command("op_none_during_init");
    init_done = 0;
    start_range(34'h80, 0, 2, 0);
    repeat (12) @(negedge clk);
    check_read(OFF_MAINT_STATUS);
    init_done = 1;
    wait_command("no_lines_during_init");
    check_after("maint_init");
    responder_mode = RESP_QUIET;
  endtask
