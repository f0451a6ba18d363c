// Error log, counters, failed-line table and interrupt tests

  localparam [3:0] CLASS_DATA_CE = 4'd5;
  localparam [3:0] CLASS_DATA_UE = 4'd6;
  localparam [3:0] CLASS_FLT_OVF = 4'd10;
  localparam SRC_FLT = 5;
  localparam SRC_DATA = 6;
  localparam SRC_SCRUB = 11;

  bit [11:0] ro_words[] = '{
      OFF_ERR_ADDR_LO,
      OFF_ERR_ADDR_HI,
      OFF_FLT_STATUS,
      OFF_FLT_DROP_LO,
      OFF_FLT_DROP_HI,
      OFF_FLT_LINE,
      OFF_FLT_LINE + 12'h4
  };
  bit [11:0] rw_words[] = '{
      OFF_IRQ_ENABLE,
      OFF_MAINT_BASE_LO,
      OFF_MAINT_BASE_HI,
      OFF_MAINT_LINES,
      OFF_MAINT_SETWAY,
      OFF_SCRUB_CTRL,
      OFF_GMASK
  };

  // Apply one cycle of error events to the model
  task automatic model_errors();
    bit first;
    first = 1;
    for (int s = 0; s < SRCS; s++) begin
      bit [3:0] c;
      c = err_code[4*s+:4];
      if (!err_valid[s] || c == 0) continue;
      if (err_count_model[c] != 16'hFFFF) err_count_model[c]++;
      irq_status_model[IRQ_ERROR] = 1;
      if (first && !err_valid_model) begin
        err_valid_model = 1;
        err_class_model = c;
        err_addr_model  = err_addr[40*s+:40];
      end else begin
        err_overflow_model = 1;
      end
      first = 0;
    end
  endtask

  // Random error events for some cycles, then quiet until they are all visible
  task automatic drive_errors(int cycles, int density, int code_limit = 16);
    repeat (cycles) begin
      for (int s = 0; s < SRCS; s++) begin
        err_valid[s] = $urandom % 100 < density;
        err_code[4*s+:4] = $urandom % code_limit;
        err_addr[40*s+:40] = {$urandom, $urandom};
      end
      model_errors();
      @(negedge clk);
    end
    quiet_inputs();
    repeat (4) @(negedge clk);
  endtask

  task automatic one_error(int source, bit [3:0] code);
    err_valid[source] = 1;
    err_code[4*source+:4] = code;
    err_addr[40*source+:40] = {$urandom, $urandom};
    model_errors();
    @(negedge clk);
    quiet_inputs();
    repeat (4) @(negedge clk);
  endtask

  task automatic check_error_log();
    check_read(OFF_ERR_STATUS);
    check_read(OFF_ERR_ADDR_LO);
    check_read(OFF_ERR_ADDR_HI);
    for (int k = 0; k < 8; k++) check_read(OFF_ERR_COUNT + 4 * k);
    check_read(OFF_IRQ_STATUS);
  endtask

  task automatic clear_error_log();
    write(OFF_ERR_STATUS, 32'h100, 4'h2);
    for (int k = 0; k < 8; k++) write(OFF_ERR_COUNT + 4 * k, $urandom, $urandom);
    write(OFF_IRQ_STATUS, 32'h7, 4'h1);
    irq_status_model = 0;
  endtask

  task automatic test_irq();
    check_read(OFF_IRQ_STATUS);
    one_error(0, 4'd1);
    check_read(OFF_IRQ_STATUS);
    if (irq !== 1'b0) note_fail("irq raised while disabled");
    write(OFF_IRQ_ENABLE, 32'h1, 4'h1);
    @(negedge clk);
    if (irq !== 1'b1) note_fail("irq low with an enabled cause");
    write(OFF_IRQ_STATUS, 32'h1, 4'h0);
    check_read(OFF_IRQ_STATUS);
    write(OFF_IRQ_STATUS, 32'h6, 4'h1);
    check_read(OFF_IRQ_STATUS);
    write(OFF_IRQ_STATUS, 32'h1, 4'h1);
    irq_status_model[IRQ_ERROR] = 0;
    @(negedge clk);
    if (irq !== 1'b0) note_fail("irq high after its cause was cleared");
    check_read(OFF_IRQ_STATUS);

    // An event in the cycle of the clearing write keeps the cause
    one_error(1, 4'd15);
    err_valid[2] = 1;
    err_code[8+:4] = 4'd12;
    model_errors();
    fork
      begin
        @(negedge clk);
        quiet_inputs();
      end
      write(OFF_IRQ_STATUS, 32'h1, 4'h1, 0);
    join
    irq_status_model[IRQ_ERROR] = 1;
    repeat (3) @(negedge clk);
    if (irq !== 1'b1) note_fail("cause set in the clearing cycle was lost");
    check_read(OFF_IRQ_STATUS);
    write(OFF_IRQ_ENABLE, 32'h0, 4'h1);
    clear_error_log();
    check_error_log();
    finish("irq");
  endtask

  task automatic test_error_log();
    int unsigned event_cycles[$];
    int kept;
    bit [39:0] late_addr;

    // Random traffic on every source
    drive_errors(300, 30);
    check_error_log();
    finish("err_random");

    // The clear needs byte lane 1 and clears the whole capture
    write(OFF_ERR_STATUS, 32'h100, 4'h1);
    check_read(OFF_ERR_STATUS);
    write(OFF_ERR_STATUS, 32'h200, 4'hF);
    check_read(OFF_ERR_STATUS);
    clear_error_log();
    check_error_log();
    one_error(7, 4'd2);
    check_error_log();
    clear_error_log();
    finish("err_clear");

    // Lowest source wins among events of one cycle
    for (int s = 0; s < SRCS; s++) begin
      for (int t = s; t < SRCS; t++) begin
        err_valid[t] = 1;
        err_code[4*t+:4] = 1 + $urandom % 15;
        err_addr[40*t+:40] = {$urandom, $urandom};
      end
      model_errors();
      @(negedge clk);
      quiet_inputs();
      repeat (4) @(negedge clk);
      check_error_log();
      write(OFF_ERR_STATUS, 32'h100, 4'h2);
    end
    one_error(SRCS - 1, 4'd14);
    check_error_log();
    one_error(0, 4'd0);
    check_error_log();
    clear_error_log();
    finish("err_priority");

    // The scrubber's source is captured alone, and loses to the data array's op reads
    one_error(SRC_SCRUB, CLASS_DATA_CE);
    check_error_log();
    clear_error_log();
    err_valid[SRC_DATA] = 1;
    err_code[4*SRC_DATA+:4] = CLASS_DATA_CE;
    err_addr[40*SRC_DATA+:40] = {$urandom, $urandom};
    err_valid[SRC_SCRUB] = 1;
    err_code[4*SRC_SCRUB+:4] = CLASS_DATA_UE;
    err_addr[40*SRC_SCRUB+:40] = {$urandom, $urandom};
    model_errors();
    @(negedge clk);
    quiet_inputs();
    repeat (4) @(negedge clk);
    check_error_log();
    if (err_class_model != CLASS_DATA_CE) note_fail("model captured the scrubber's event");
    err_valid[SRC_SCRUB] = 1;
    err_code[4*SRC_SCRUB+:4] = CLASS_DATA_UE;
    model_errors();
    @(negedge clk);
    quiet_inputs();
    repeat (4) @(negedge clk);
    check_error_log();
    clear_error_log();
    finish("err_scrubber");

    // Saturation of one class under every source at once
    for (int i = 0; i < 6000; i++) begin
      err_valid = '1;
      err_code  = {SRCS{4'd15}};
      model_errors();
      @(negedge clk);
    end
    quiet_inputs();
    repeat (4) @(negedge clk);
    check_error_log();
    if (err_count_model[15] != 16'hFFFF) note_fail("saturation not reached by the model");
    clear_error_log();
    finish("err_saturate");

    // A count cleared under traffic restarts from the events of the clearing cycle
    kept = 0;
    event_cycles.delete();
    fork
      begin
        repeat (20) begin
          err_valid[6] = 1;
          err_code[24+:4] = 4'd5;
          event_cycles.push_back(cyc);
          @(negedge clk);
        end
        quiet_inputs();
      end
      begin
        repeat (8) @(negedge clk);
        write(OFF_ERR_COUNT + 8, 32'h0, 4'h0, 0);
      end
    join
    repeat (4) @(negedge clk);
    foreach (event_cycles[i]) if (event_cycles[i] + ERR_KEEP >= access_cyc) kept++;
    err_count_model[4] = 0;
    err_count_model[5] = kept;
    err_valid_model = 1;
    err_class_model = 5;
    err_addr_model = 0;
    err_overflow_model = 1;
    irq_status_model[IRQ_ERROR] = 1;
    check_read(OFF_ERR_COUNT + 8);
    clear_error_log();

    // An error arriving with the status clear is captured after it
    one_error(3, 4'd7);
    late_addr = {$urandom, $urandom};
    err_valid[4] = 1;
    err_code[16+:4] = 4'd9;
    err_addr[160+:40] = late_addr;
    fork
      begin
        @(negedge clk);
        quiet_inputs();
      end
      write(OFF_ERR_STATUS, 32'h100, 4'h2, 0);
    join
    err_overflow_model = 0;
    err_valid_model = 1;
    err_class_model = 9;
    err_addr_model = late_addr;
    err_count_model[9]++;
    repeat (4) @(negedge clk);
    check_error_log();

    // One cycle earlier it is captured before the clear and cleared with it
    write(OFF_ERR_STATUS, 32'h100, 4'h2);
    err_valid[4] = 1;
    err_code[16+:4] = 4'd9;
    err_addr[160+:40] = {$urandom, $urandom};
    model_errors();
    @(negedge clk);
    quiet_inputs();
    write(OFF_ERR_STATUS, 32'h100, 4'h2, 0);
    repeat (4) @(negedge clk);
    check_error_log();
    clear_error_log();
    finish("err_clear_cycle");
  endtask

  // Counter events for some cycles
  task automatic drive_counters(int cycles, int density);
    repeat (cycles) begin
      evt_valid = $urandom % 100 < density;
      evt_part = $urandom % PARTS;
      evt_hit = $urandom % 2;
      evt_evict = !evt_hit && $urandom % 2;
      evt_wback = evt_evict && $urandom % 2;
      if (evt_valid) begin
        counter_model[evt_part][evt_hit ? HIT : MISS]++;
        if (evt_evict) counter_model[evt_part][EVICT]++;
        if (evt_wback) counter_model[evt_part][WBACK]++;
      end
      @(negedge clk);
    end
    quiet_inputs();
    repeat (3) @(negedge clk);
  endtask

  task automatic check_counters();
    for (int a = 0; a < 16 * PARTS; a += 4) check_read(OFF_COUNTER + a);
  endtask

  task automatic test_counters();
    int unsigned event_cycles[$];
    int kept;

    drive_counters(500, 70);
    check_counters();
    for (int a = 0; a < 16 * PARTS; a += 4) write(OFF_COUNTER + a, $urandom, $urandom);
    check_counters();
    finish("counters");

    // Wrap past the top
    u_dut.u_counters.g_part[0].g_kind[0].count_reg = 32'hFFFF_FFFE;
    counter_model[0][HIT] = 32'hFFFF_FFFE;
    evt_valid = 1;
    evt_part = 0;
    evt_hit = 1;
    repeat (3) @(negedge clk);
    quiet_inputs();
    repeat (3) @(negedge clk);
    counter_model[0][HIT] += 3;
    check_counters();

    // Two write-backs in one cycle carry into the upper half
    for (int low = 32'hFFFE; low <= 32'hFFFF; low++) begin
      u_dut.u_counters.g_part[0].g_kind[3].count_reg = low;
      counter_model[0][WBACK] = low + 2;
      counter_model[0][MISS]++;
      counter_model[0][EVICT]++;
      evt_valid = 1;
      evt_part = 0;
      evt_hit = 0;
      evt_evict = 1;
      evt_wback = 1;
      force u_dut.u_counters.maint_wback = 1'b1;
      force u_dut.u_counters.maint_part = 2'd0;
      @(negedge clk);
      quiet_inputs();
      release u_dut.u_counters.maint_wback;
      release u_dut.u_counters.maint_part;
      repeat (4) @(negedge clk);
      check_counters();
    end
    finish("counter_wrap");

    // A counter cleared under traffic restarts from the events of the clearing cycle
    kept = 0;
    event_cycles.delete();
    fork
      begin
        repeat (20) begin
          evt_valid = 1;
          evt_part = PARTS - 1;
          evt_hit = 0;
          evt_evict = 1;
          evt_wback = 1;
          event_cycles.push_back(cyc);
          @(negedge clk);
        end
        quiet_inputs();
      end
      begin
        repeat (8) @(negedge clk);
        write(OFF_COUNTER + 16 * (PARTS - 1) + 4, 32'hFFFF_FFFF, 4'hF, 0);
      end
    join
    repeat (3) @(negedge clk);
    foreach (event_cycles[i]) if (event_cycles[i] + CNT_KEEP >= access_cyc) kept++;
    counter_model[PARTS-1][MISS] = kept;
    counter_model[PARTS-1][EVICT] += 20;
    counter_model[PARTS-1][WBACK] += 20;
    check_counters();
    finish("counter_clear_cycle");
  endtask

  // Table clears appear in the access phase of the write only
  always @(posedge clk) begin
    bit [3:0] want;
    bit want_ovf;
    if (rst_n) begin
      want = 0;
      want_ovf = 0;
      if (psel && penable && pwrite && paddr[11:2] == OFF_FLT_CLEAR[11:2]) begin
        want = pstrb[0] ? pwdata[3:0] : 4'd0;
        want_ovf = pstrb[1] && pwdata[8];
      end
      if (flt_clear !== want || flt_ovf_clear !== want_ovf)
        note_fail($sformatf("table clear %0h %0b, expected %0h %0b", flt_clear, flt_ovf_clear,
                            want, want_ovf));
    end
  end

  task automatic check_flt();
    check_read(OFF_FLT_STATUS);
    check_read(OFF_FLT_CLEAR);
    check_read(OFF_FLT_DROP_LO);
    check_read(OFF_FLT_DROP_HI);
    for (int i = 0; i < FLT_ROWS; i++) begin
      check_read(OFF_FLT_LINE + 8 * i);
      check_read(OFF_FLT_LINE + 8 * i + 4);
    end
  endtask

  task automatic test_flt();
    for (int i = 0; i < 20; i++) begin
      flt_valid = $urandom;
      flt_ovf = $urandom;
      for (int e = 0; e < FLT_ROWS; e++) flt_line[34*e+:34] = {$urandom, $urandom};
      flt_drop_line = {$urandom, $urandom};
      check_flt();
      write(OFF_FLT_CLEAR, $urandom, $urandom);
    end
    flt_valid = 0;
    flt_ovf = 0;
    finish("flt_registers");

    // The cause bit rises for a second write-back failure only
    // Such a failure either enters the table or drops its line, and the drop's error event
    // follows it a cycle later without raising the bit again.
    wb_fail_valid = 1;
    @(negedge clk);
    wb_fail_valid = 0;
    irq_status_model[IRQ_FLT] = 1;
    repeat (3) @(negedge clk);
    check_read(OFF_IRQ_STATUS);
    write(OFF_IRQ_STATUS, 32'h4, 4'h1);
    irq_status_model[IRQ_FLT] = 0;
    one_error(0, CLASS_FLT_OVF);
    check_read(OFF_IRQ_STATUS);
    one_error(SRC_FLT, 4'd3);
    check_read(OFF_IRQ_STATUS);
    one_error(SRC_FLT, CLASS_FLT_OVF);
    check_error_log();
    clear_error_log();
    check_error_log();
    finish("flt_irq");
  endtask
