// Data array unit testbench
`include "akg_defs.vh"

module tb_data;
  import data_tb_pkg::*;

  localparam int WAYS = 1 << WAY_W;
  localparam int SETS = 1 << SET_W;
  localparam int MSHRS = 4;
  localparam longint MAX_CYCLES = 200000;
  localparam int RT_DEPTH = 16;

  logic clk = 0;
  always #5 clk = !clk;

  data_if #(
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .MSHR_W(2),
      .WBUF_W(2)
  ) vif (
      .clk(clk)
  );

  akg_data #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_dut (
      .clk(clk),
      .rst_n(vif.rst_n),
      .dt_ret_valid(vif.dt_ret_valid),
      .dt_ret_write(vif.dt_ret_write),
      .dt_ret_slot(vif.dt_ret_slot),
      .dt_ret_resp(vif.dt_ret_resp),
      .dt_ret_data(vif.dt_ret_data),
      .dt_wdb_rd_valid(vif.dt_wdb_rd_valid),
      .dt_wdb_rd_slot(vif.dt_wdb_rd_slot),
      .fe_wdb_rd_data(vif.fe_wdb_rd_data),
      .fe_wdb_rd_strb(vif.fe_wdb_rd_strb),
      .fe_wdb_rd_ue(vif.fe_wdb_rd_ue),
      .ms_dt_fill_valid(vif.ms_dt_fill_valid),
      .ms_dt_fill_ntgt(vif.ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(vif.ms_dt_fill_tgt_write),
      .ms_dt_fill_tgt_slot(vif.ms_dt_fill_tgt_slot),
      .ms_dt_fill_resp(vif.ms_dt_fill_resp),
      .ms_dt_fill_data(vif.ms_dt_fill_data),
      .ms_dt_fill_ue(vif.ms_dt_fill_ue),
      .ms_dt_fill_nofetch(vif.ms_dt_fill_nofetch),
      .tp_dop_valid(vif.tp_dop_valid),
      .tp_dop_cmt_valid(vif.tp_dop_valid),
      .tp_dop_sys(1'b0),
      .tp_dop_kind(vif.tp_dop_kind),
      .tp_dop_set(vif.tp_dop_set),
      .tp_dop_way(vif.tp_dop_way),
      .tp_dop_slot(vif.tp_dop_slot),
      .tp_dop_write(vif.tp_dop_write),
      .tp_dop_half(vif.tp_dop_half),
      .tp_dop_half_full(vif.tp_dop_half_full),
      .tp_dop_resp(vif.tp_dop_resp),
      .tp_dop_mshr(vif.tp_dop_mshr),
      .tp_dop_wbuf(vif.tp_dop_wbuf),
      .tp_dop_noalloc(vif.tp_dop_noalloc),
      .tp_dop_tag(vif.tp_dop_tag),
      .tp_dop_dirty(vif.tp_dop_dirty),
      .dt_hold_req(vif.dt_hold_req),
      .dt_init_done(vif.dt_init_done),
      .dt_wb_valid(vif.dt_wb_valid),
      .dt_wb_idx(vif.dt_wb_idx),
      .dt_wb_data(vif.dt_wb_data),
      .dt_wb_strb(vif.dt_wb_strb),
      .dt_wb_poison(vif.dt_wb_poison),
      .dt_wb_drop(vif.dt_wb_drop),
      .dt_wb_words(vif.dt_wb_words),
      .dt_wb_rd_valid(vif.dt_wb_rd_valid),
      .dt_wb_rd_idx(vif.dt_wb_rd_idx),
      .wb_dt_rd_data(vif.wb_dt_rd_data),
      .wb_dt_rd_ue(vif.wb_dt_rd_ue),
      .wb_dt_rd_wait(vif.wb_dt_rd_wait),
      .wb_dt_cmp_valid(vif.wb_dt_cmp_valid),
      .wb_dt_cmp_slot(vif.wb_dt_cmp_slot),
      .wb_dt_cmp_resp(vif.wb_dt_cmp_resp),
      .dt_wb_cmp_ready(vif.dt_wb_cmp_ready),
      .dt_err_valid(vif.dt_err_valid),
      .dt_err_code(vif.dt_err_code),
      .dt_err_addr(vif.dt_err_addr),
      .dt_rt_valid(vif.dt_rt_valid),
      .dt_rt_set(vif.dt_rt_set),
      .dt_rt_way(vif.dt_rt_way),
      .dt_rt_tag(vif.dt_rt_tag),
      .dt_rt_any(vif.dt_rt_any),
      .dt_rt_room(vif.dt_rt_room),
      .tp_rt_ready(vif.tp_rt_ready),
      .tp_rt_done_valid(vif.tp_rt_done_valid),
      .tp_rt_done_retry(vif.tp_rt_done_retry),
      .tp_rt_done_wb(vif.tp_rt_done_wb),
      .rg_scrub_enable(1'b1),
      .rg_scrub_interval(`AKG_SCRUB_INTERVAL_MIN)
  );

  data_env env;

  // Apply queued bit flips
  always @(negedge clk) begin
    int row;
    int bank;
    int index;
    if (env != null) begin
      while (env.flip_row.size() > 0) begin
        row   = env.flip_row.pop_front();
        bank  = env.flip_bank.pop_front();
        index = env.flip_bit.pop_front();
        if (bank == 0) u_dut.u_bank0.flip_bit(row, index);
        else u_dut.u_bank1.flip_bit(row, index);
      end
    end
  end

  // Note scrub reads
  // No flip is injected under a pending scrub rewrite.
  always @(negedge clk) begin
    if (env != null && u_dut.scrub_go) env.scrub_touch[u_dut.scrub_row] = env.cycle;
  end

  // Stop a hung run
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

  function automatic bit [287:0] bank_row(int bank, int row);
    return (bank == 0) ? u_dut.u_bank0.peek(row) : u_dut.u_bank1.peek(row);
  endfunction

  // Compare the array with the model
  function automatic int check_array(string name);
    int errors = 0;
    for (int r = 0; r < ROWS; r++) begin
      for (int b = 0; b < 2; b++) begin
        bit [287:0] stored = bank_row(b, r);
        for (int w = 0; w < 4; w++) begin
          bit [71:0] expect_code = encode_word(env.mem[r][b*256+w*64+:64]);
          int distance = $countones(stored[w*72+:72] ^ expect_code);
          int flipped = env.flips[r][b*4+w];
          if ((flipped == 0 && distance != 0) || (flipped == 1 && distance > 1) ||
              (flipped == 2 && distance != 2)) begin
            errors++;
            if (errors < 5)
              $error(
                  "%s: row %0d bank %0d word %0d differs in %0d bits, %0d injected",
                  name,
                  r,
                  b,
                  w,
                  distance,
                  flipped
              );
          end
        end
      end
    end
    return errors;
  endfunction

  // Count dropped scrub rewrites
  int scrub_drops = 0;

  always @(posedge clk) begin
    if (u_dut.merge_valid && u_dut.merge_rewrite && u_dut.merge_scrub && !u_dut.rewrite_ok)
      scrub_drops++;
  end

  // Count evictions that wait for a fill's retire decision
  int late_evictions = 0;

  always @(posedge clk) begin
    if (u_dut.u_stage.u_retire.snap_valid_reg[1] && u_dut.u_stage.u_retire.snap_fill_hit) late_evictions++;
  end

  function automatic bit row_matches(int row);
    for (int b = 0; b < 2; b++)
    for (int w = 0; w < 4; w++)
    if (bank_row(b, row) [w*72+:72] != encode_word(env.mem[row][b*256+w*64+:64])) return 0;
    return 1;
  endfunction

  // Wait for a scrub read
  task automatic wait_scrub(int row);
    int n = 0;
    do begin
      env.step();
      n++;
    end while (!(u_dut.scrub_go && u_dut.scrub_row == row) && n < 8 * ROWS);
    if (n >= 8 * ROWS) env.fail($sformatf("scrubber never read row %0d", row));
  endtask

  task automatic test_scrub();
    spec_t ops[$];
    spec_t s;
    int ce_before = env.ce_events;
    int ue_before = env.ue_events;
    int drops_before;

    env.inject(5, 3, 1);
    wait_scrub(5);
    repeat (20) env.step();
    if (!row_matches(5)) env.fail("scrubber left the flipped bit in row 5");
    if (env.ce_events == ce_before) env.fail("no corrected-error event from the scrubber");
    env.flips[5][3] = 0;
    $display("[%0d] scrubber rewrites a corrected row done: %0d passed, %0d failed", env.cycle,
             env.passed, env.failed);

    env.inject(6, 6, 2);
    wait_scrub(6);
    repeat (40) env.step();
    if (env.ue_events == ue_before) env.fail("no uncorrectable-error event from the scrubber");
    if (env.last_rt_row != 6 || env.retires_any == 0) env.fail("no scrubber retire of row 6");
    $display("[%0d] scrubber retires an uncorrectable row done: %0d passed, %0d failed", env.cycle,
             env.passed, env.failed);

    // Write the row right behind the scrub read
    drops_before = scrub_drops;
    env.inject(7, 0, 1);
    wait_scrub(7);
    env.op_q.push_back(make_spec(WRITE, 7, 3, 3));
    env.drain("write queued behind a scrub read");
    ops.push_back(make_spec(READ, 7));
    env.run_ops("scrub rewrite dropped behind a queued write", ops);
    if (scrub_drops == drops_before) env.fail("scrub rewrite of row 7 not dropped");

    // Land a write under a scrub read
    // The write must commit right after the scrub read of the row before, so an owed bubble can
    // spoil an attempt. The flip goes in only then, so the scrubber cannot fix it a pass early.
    drops_before = scrub_drops;
    for (int attempt = 1; attempt <= 8 && scrub_drops == drops_before; attempt++) begin
      wait_scrub(8);
      env.inject(9, 1, 1);
      env.op_q.push_back(make_spec(WRITE, 9, 1, 0));
      env.drain($sformatf("write landing under a scrub read, attempt %0d", attempt));
      ops.delete();
      ops.push_back(make_spec(READ, 9));
      env.run_ops("read after the landed write", ops);
    end
    if (scrub_drops == drops_before) env.fail("scrub rewrite of row 9 not dropped");

    // Refuse a write of a clean line whose scrubber retire waits at the head
    // The head names no tag and knows nothing of the line, so the eviction that its retire issues
    // must take the write's empty mask and be dropped.
    env.rt_auto = 0;
    env.flush_retires();
    env.row_dirty[31] = 0;
    env.inject(31, 5, 2);
    wait_scrub(31);
    for (int n = 0; n < 600 && !(vif.dt_rt_valid && {vif.dt_rt_set, vif.dt_rt_way} == 31); n++) begin
      env.step();
      if (vif.dt_rt_valid && !vif.tp_rt_ready && {vif.dt_rt_set, vif.dt_rt_way} != 31 &&
          env.grant_ok())
        env.grant_retire();
    end
    env.wait_retire_offer("scrubber retire held at the head", 31);
    ops.delete();
    s = make_spec(WRITE, 31, 1, 1);
    s.wdb_ue = 1;
    ops.push_back(s);
    env.run_ops("refused write of the clean line behind the scrubber's retire", ops);
    env.rt_want = 1;
    env.grant_head("scrubber retire of a line that a refused write left dirty", 31);
    env.rt_want = -1;
    env.drain("scrubber retire drops the line");
    env.flush_retires();
    ops.delete();
    ops.push_back(make_spec(WRITE, 31, 3, 3));
    env.run_ops("rewrite row 31", ops);
    env.rt_auto = 1;
  endtask

  // Compare one row of the array with the model
  function automatic void check_row(string name, int row);
    int errors = 0;
    for (int w = 0; w < 8; w++) begin
      bit [71:0] expect_code = encode_word(env.mem[row][w*64+:64]);
      int distance = $countones(bank_row(w / 4, row) [(w%4)*72+:72] ^ expect_code);
      if (distance != ((env.flips[row][w] == 2) ? 2 : 0)) begin
        errors++;
        env.fail($sformatf("%s: row %0d word %0d differs in %0d bits", name, row, w, distance));
      end
    end
    if (errors == 0) env.passed++;
  endfunction

  // Issue a fill with two write targets and a read target, with the strobes given
  // The strobes are replaced once the fill has been issued and before its targets are read, so
  // the expectations are set again here from them.
  task automatic refused_fill(int row, bit nofetch, bit [7:0] fill_ue, bit [63:0] strobes[2]);
    spec_t s;
    fill_t f;
    line_t line;
    bit [7:0] bad;
    bit [1:0] bad_half;
    bit applied;
    bit [7:0] applied_words;
    int slot;

    s = make_spec(FILL, row);
    s.nofetch = nofetch;
    s.fill_ue = fill_ue;
    s.ntgt = 3;
    s.nwr = 2;
    s.full = 0;
    s.tgt_wdb_ue = nofetch ? 4'b0001 : 4'b0000;
    env.op_q.push_back(s);
    while (env.op_q.size() > 0) env.step();

    // Replay the merges as the specification states them
    f = env.fill_q[$];
    line = f.data;
    bad = nofetch ? 8'hff : fill_ue;
    applied = 0;
    applied_words = 0;
    for (int t = 0; t < 2; t++) begin
      bit [7:0] touched;
      bit [7:0] covered;
      slot = f.tgt_slot[t*6+:6];
      if (!(nofetch && t == 0)) env.wdb_strb[slot] = strobes[t];
      for (int w = 0; w < 8; w++) begin
        touched[w] = |env.wdb_strb[slot][w*8+:8];
        covered[w] = &env.wdb_strb[slot][w*8+:8];
      end
      if (env.wdb_ue[slot] != 0 || (touched & ~covered & bad) != 0) begin
        env.exp_wr_resp[slot] = 2'b10;
      end else begin
        env.exp_wr_resp[slot] = 2'b00;
        for (int b = 0; b < 64; b++)
        if (env.wdb_strb[slot][b]) line[b*8+:8] = env.wdb_data[slot][b*8+:8];
        bad &= ~covered;
        applied = 1;
        applied_words |= touched;
      end
    end
    bad_half = {|bad[7:4], |bad[3:0]};
    slot = f.tgt_slot[12+:6];
    env.exp_rd_data[slot] = line;
    env.exp_rd_resp[slot] = {bad_half[1] ? 2'b10 : 2'b00, bad_half[0] ? 2'b10 : 2'b00};
    env.exp_rd_chk[slot] = ~bad_half;
    env.mem[row] = line;
    for (int w = 0; w < 8; w++) env.flips[row][w] = bad[w] ? 2 : 0;
    env.mask_known[row] = (bad != 0) || !applied;
    env.mask_words[row] = applied_words;
    env.drain($sformatf("fill of row %0d with a refused merge", row));
    check_row("line after a refused merge", row);
  endtask

  // Test merged targets that write part of an uncorrectable word
  // Such a target is answered SLVERR and changes neither the line, nor its bad words, nor the
  // clean flag of the retire that a fill without a fetch raises. The testbench top holds the
  // scrubber off.
  task automatic test_refused_merges();
    spec_t ops[$];
    spec_t s;
    bit [63:0] strobes[2];
    env.rt_auto = 0;
    env.flush_retires();

    // Part of word 0 behind a failed full-line write
    strobes[1] = 64'h0000_0000_0000_003f;
    refused_fill(17, 1, 8'h00, strobes);
    env.wait_retire_offer("refused part-word merge", 17);
    s = make_spec(EVICT, 17);
    s.expect_drop = 1;
    ops.push_back(s);
    env.run_ops("eviction of the line before its retire", ops);
    env.expect_retire("a refused part-word merge leaves the retire clean", 17, 1);
    env.flush_retires();

    // Word 2 whole and part of word 5
    strobes[1] = 64'h0000_0e00_00ff_0000;
    refused_fill(18, 1, 8'h00, strobes);
    env.wait_retire_offer("refused whole and part-word merge", 18);
    ops.delete();
    s.row = 18;
    ops.push_back(s);
    env.run_ops("eviction of the line before its retire", ops);
    env.expect_retire("a refused whole and part-word merge leaves the retire clean", 18, 1);
    env.flush_retires();

    // Part of the bad word of a fetched line and whole good words, then a good merge
    strobes[0] = 64'h0000_ff00_ff00_1c0f;
    strobes[1] = 64'h0000_0000_00f0_0000;
    refused_fill(19, 0, 8'h02, strobes);
    env.expect_retire("a fetched fill that keeps a bad word retires with its merged words", 19, 0);
    env.flush_retires();

    // Rewrite the failed rows
    ops.delete();
    for (int r = 17; r < 20; r++) ops.push_back(make_spec(WRITE, r, 3, 3));
    env.run_ops("rewrite the rows of the refused merges", ops);
    env.flush_retires();
  endtask

  // Note raises that meet a pop, and the rows of granted retires
  int meet_count = -1;
  bit granted_rows[int];

  always @(negedge clk) begin
    if (vif.rst_n && u_dut.u_stage.u_retire.push && u_dut.u_stage.u_retire.pop)
      meet_count = u_dut.u_stage.u_retire.count_reg;
    if (vif.dt_rt_valid && vif.tp_rt_ready) granted_rows[{vif.dt_rt_set, vif.dt_rt_way}] = 1;
  end

  // Meet a pop with a raise while the retire queue holds queued entries
  // The raise comes from a read of a new failing row that issues in the cycle after the head is
  // granted, so it reaches D3 in the cycle of the head's done. A second read of that row follows
  // in the next cycle and must merge into the new tail. The bubble due in that cycle is given one
  // cycle late, which the unit takes as a late credit.
  task automatic retire_meet(string name, int rows[$], int queued);
    spec_t ops[$];
    int meet_row = rows[queued];
    int n = 0;
    int late;
    bit granted = 0;

    granted_rows.delete();
    meet_count = -1;
    for (int i = 0; i < queued; i++) ops.push_back(make_spec(READ, rows[i]));
    env.run_ops($sformatf("fill the retire queue to %0d", queued), ops);
    if (u_dut.u_stage.u_retire.count_reg != queued)
      env.fail($sformatf("%0d retires queued, not %0d", u_dut.u_stage.u_retire.count_reg, queued));

    // Grant the head with the next cycle free for the read
    while (!granted && n < 300) begin
      env.step();
      n++;
      if (vif.dt_rt_valid && !vif.tp_rt_ready && env.owed == 0 && env.op_q.size() == 0 &&
          !env.bubble_due.exists(env.cycle + 1) && env.grant_ok()) begin
        env.grant_retire();
        env.op_q.push_back(make_spec(READ, meet_row));
        env.op_q.push_back(make_spec(READ, meet_row));
        if (env.bubble_due.exists(env.cycle + 2)) begin
          late = env.bubble_due[env.cycle+2];
          env.bubble_due.delete(env.cycle + 2);
          if (env.bubble_due.exists(env.cycle + 3)) late += env.bubble_due[env.cycle+3];
          env.bubble_due[env.cycle+3] = late;
        end
        granted = 1;
      end
    end
    if (!granted) env.fail($sformatf("%s: head never offered", name));
    env.drain($sformatf("reads of row %0d around the head's retire", meet_row));
    if (meet_count != queued)
      env.fail($sformatf("%s: raise met a pop with %0d queued, not %0d", name, meet_count, queued));
    if (u_dut.u_stage.u_retire.count_reg != queued)
      env.fail($sformatf("%s: %0d retires queued after the second raise, not %0d", name,
                         u_dut.u_stage.u_retire.count_reg, queued));

    // Take every queued retire
    env.flush_retires(40 * queued);
    for (int i = 0; i <= queued; i++)
      if (!granted_rows.exists(rows[i]))
        env.fail($sformatf("%s: row %0d never retired", name, rows[i]));
    if (u_dut.u_stage.u_retire.count_reg != 0 || vif.dt_rt_valid)
      env.fail($sformatf("%s: %0d retires left queued", name, u_dut.u_stage.u_retire.count_reg));
    $display("[%0d] %s done: %0d passed, %0d failed", env.cycle, name, env.passed, env.failed);
  endtask

  // Watch a write to a way's previous line
  // It must reach the array's masks only after the fill of the new line has captured its data.
  int watch_row = -1;
  bit [TAG_W-1:0] watch_tag;
  bit watch_captured;
  bit watch_reached;

  always @(posedge clk) begin
    if (watch_row >= 0) begin
      if (u_dut.fill_cap && (u_dut.d2_row == watch_row)) watch_captured <= 1;
      if (watch_captured && u_dut.apply_valid && (u_dut.merge_row == watch_row) &&
          (u_dut.merge_tag == watch_tag))
        watch_reached <= 1;
    end
  end

  // Test a write to the previous line that lands after the fill of a new line
  // A partial write waits behind a full-half write to its row and reissues after the fill of the
  // next line has captured its data. The fill's only write target is refused, so its retire must
  // find the new line unchanged and drop its eviction. The testbench top holds the scrubber off.
  task automatic test_old_line_write();
    spec_t ops[$];
    spec_t s;
    int row = -1;

    env.rt_auto = 0;
    env.flush_retires();

    // Pick a row without flips
    for (int r = ROWS - 1; r >= 0 && row < 0; r--) begin
      row = r;
      for (int w = 0; w < 8; w++) if (env.flips[r][w] != 0) row = -1;
    end
    if (row < 0) begin
      env.fail("old line write: no row without flips");
      return;
    end

    // Make the old line dirty and forget its mask
    ops.push_back(make_spec(WRITE, row, 3, 3));
    env.run_ops("old line setup", ops);
    env.flush_retires();
    env.mask_known[row] = 0;

    // Queue the old line's writes and eviction ahead of the new line's fill
    watch_row = row;
    watch_tag = env.row_tag[row];
    watch_captured = 0;
    watch_reached = 0;
    ops.delete();
    ops.push_back(make_spec(WRITE, row, 1, 1));
    ops.push_back(make_spec(WRITE, row, 2, 0));
    ops.push_back(make_spec(EVICT, row));
    s = make_spec(FILL, row);
    s.nofetch = 1;
    s.ntgt = 2;
    s.nwr = 1;
    s.tgt_wdb_ue = 4'b0001;
    ops.push_back(s);
    env.run_ops("write to the previous line lands after the fill", ops);
    if (!watch_reached) env.fail("old line write: the write landed before the fill's capture");
    watch_row = -1;
    env.expect_retire("the fill's retire leaves out the previous line's write", row, 1);
    env.flush_retires();
    env.rt_auto = 1;
  endtask

  // Fill the retire queue and meet a pop with a raise
  // The tag pipe holds every retire until the queue is full. The testbench top holds the
  // scrubber off.
  task automatic test_retire_full();
    spec_t ops[$];
    int rows[$];
    bit clean;

    env.rt_auto = 0;
    env.rt_retry_off = 1;
    env.honor_room = 0;
    env.flush_retires();

    // Pick rows without flips
    for (int r = 0; r < ROWS && rows.size() < RT_DEPTH + 1; r++) begin
      clean = 1;
      for (int w = 0; w < 8; w++) if (env.flips[r][w] != 0) clean = 0;
      if (clean) rows.push_back(r);
    end
    if (rows.size() <= RT_DEPTH) env.fail($sformatf("only %0d rows without flips", rows.size()));
    foreach (rows[i]) env.inject(rows[i], $urandom_range(7), 2);
    repeat (2) env.step();

    retire_meet("raise and pop meet with the retire queue full", rows, RT_DEPTH);
    retire_meet("raise and pop meet with one entry free", rows, RT_DEPTH - 1);

    // Rewrite the failed rows
    foreach (rows[i]) ops.push_back(make_spec(WRITE, rows[i], 3, 3));
    env.run_ops("rewrite the failed rows", ops);
    env.flush_retires();
    env.rt_retry_off = 0;
    env.honor_room = 1;
    env.rt_auto = 1;
  endtask

  initial begin
    int init_cycles;
    int errors;
    env = new(vif);
    vif.rst_n = 0;
    env.drive_idle();
    repeat (5) @(posedge clk);
    #1 vif.rst_n = 1;

    // Check the initialization walk
    init_cycles = 0;
    while (!vif.dt_init_done) begin
      @(posedge clk);
      #1 init_cycles++;
    end
    $display("[init] walk took %0d cycles for %0d rows", init_cycles, ROWS);
    errors = check_array("after initialization");
    if (init_cycles != ROWS) begin
      $error("initialization took %0d cycles", init_cycles);
      errors++;
    end
    env.failed += errors;
    if (errors == 0) env.passed++;

    env.test_latency();
    env.test_write_order();
    env.test_starvation();
    env.test_errors();
    env.test_fill();
    force u_dut.u_scrub.enable = 1'b0;
    env.test_retire();
    env.test_retire_window();
    env.test_nofetch();
    test_refused_merges();
    env.test_retire_masks();
    test_retire_full();
    release u_dut.u_scrub.enable;
    env.test_buffer_errors();
    test_scrub();
    env.test_random(60000);

    errors = check_array("after random traffic");
    env.failed += errors;
    if (errors == 0) env.passed++;
    force u_dut.u_scrub.enable = 1'b0;
    test_old_line_write();
    release u_dut.u_scrub.enable;
    $display("%0d CE events, %0d UE events, worst write completion %0d cycles", env.ce_events,
             env.ue_events, env.worst_write);
    $display("%0d retires (%0d from the scrubber, %0d written back, %0d retried), %0d write-backs dropped",
             env.retires, env.retires_any, env.retires_wb, env.retries, env.drops);
    $display("%0d ops held for retire room", env.room_waits);
    $display("%0d evictions waited for the retire decision of a fill",
             late_evictions);
    $display("%0d passed, %0d failed", env.passed, env.failed);
    if (env.failed != 0) $fatal(1, "tb_data failed");
    $finish;
  end

endmodule
