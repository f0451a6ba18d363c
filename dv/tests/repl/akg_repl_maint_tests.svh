// Replacement prediction with maintenance commands beside the traffic

class akg_test_repl_predict_maint extends akg_test_repl_predict;
  bit busy = 0;
  int unsigned command_op;
  int unsigned command_scope;
  longint unsigned command_start;
  int unsigned started[4][3];
  int unsigned commands = 0;
  int unsigned completed = 0;
  int unsigned dropped = 0;
  int unsigned beside = 0;

  function new(akg_env env);
    super.new(env);
    name = "repl_predict_maint";
    model.scoreboard = env.scoreboard;
  endfunction

  // Send reads only while an invalidate runs, so that no write is open to a dirty line it drops
  virtual function akg_axi_burst random_request();
    akg_axi_burst b;
    b = super.random_request();
    if (busy && command_op == AKG_SLC_MAINT_OP_INVALIDATE && b.write) b = line_op(0, b.addr, -1, int'(b.user[1:0]));
    return b;
  endfunction

  task reg_write(bit [11:0] addr, bit [31:0] data, string what);
    bit slverr;
    env.apb.write(addr, data, slverr);
    expect_true(!slverr, $sformatf("%s: %s write answered PSLVERR", name, what));
  endtask

  // Start the next command in turn of every operation and scope, on the pool's lines, sets or
  // partitions
  task start_command();
    bit [39:0] base;
    longint unsigned lines;
    int unsigned part;
    int unsigned set;
    int unsigned way;
    command_op = AKG_SLC_MAINT_OP_CLEAN + (commands % 9) / 3;
    command_scope = AKG_SLC_MAINT_SCOPE_RANGE + commands % 3;
    commands++;
    part = $urandom_range(env.parts - 1);
    base = pool_line();
    set = env.set_of(base);
    way = $urandom_range(env.ways - 1);

    // A range of up to four lines goes line by line, a longer one set by set over two tags
    lines = $urandom_range(2) == 0 ? env.sets + longint'($urandom_range(env.sets)) : $urandom_range(1, 4);
    reg_write(AKG_SLC_MAINT_BASE_LO_OFFSET, base[31:0], "MAINT_BASE_LO");
    reg_write(AKG_SLC_MAINT_BASE_HI_OFFSET, 32'(base[39:32]), "MAINT_BASE_HI");
    reg_write(AKG_SLC_MAINT_LINES_OFFSET, 32'(lines), "MAINT_LINES");
    reg_write(AKG_SLC_MAINT_SETWAY_OFFSET, (32'(way) << AKG_SLC_MAINT_SETWAY_WAY_SHIFT) | 32'(set), "MAINT_SETWAY");
    reg_write(AKG_SLC_MAINT_STATUS_OFFSET, AKG_SLC_MAINT_STATUS_DONE_MASK, "MAINT_STATUS");
    model.maint_begin(command_op, command_scope, part, base[39:6], lines, set, way);
    reg_write(AKG_SLC_MAINT_CMD_OFFSET, AKG_SLC_MAINT_CMD(command_op, command_scope, part), "MAINT_CMD");
    command_start = env.sys.cycle;
    busy = 1;
    started[command_op][command_scope]++;
    akg_report::info($sformatf("%s: command op %0d scope %0d part %0d base %010h lines %0d set %0d way %0d started",
                               name, command_op, command_scope, part, base, lines, set, way));
  endtask

  // Tell the model that the command has ended once MAINT_STATUS shows it
  task poll_command();
    bit [31:0] status;
    bit slverr;
    env.apb.read(AKG_SLC_MAINT_STATUS_OFFSET, status, slverr);
    if (slverr || status[AKG_SLC_MAINT_STATUS_BUSY_SHIFT] || !status[AKG_SLC_MAINT_STATUS_DONE_SHIFT]) return;
    model.maint_end();
    busy = 0;
    completed++;
    akg_report::info($sformatf("%s: command op %0d scope %0d done after %0d cycles", name, command_op, command_scope,
                               env.sys.cycle - command_start));
  endtask

  // Give a dirty line that an invalidate dropped memory's copy in the scoreboard and the shadow,
  // now that no request to it is open
  function void take_dropped();
    akg_line_set images;
    bit [511:0] value;
    dropped += model.dropped_dirty.size();
    foreach (model.dropped_dirty[i]) begin
      value = env.mem.peek(model.dropped_dirty[i]);
      images = new();
      images.images.push_back('{value, 64'd0});
      env.scoreboard.image[model.dropped_dirty[i]] = images;
      for (int k = 0; k < 64; k++) shadow[{model.dropped_dirty[i], 6'(k)}] = value[k*8+:8];
    end
    model.dropped_dirty.delete();
  endfunction

  virtual task between_requests(int unsigned n);
    int unsigned waited;
    take_dropped();
    if (busy) beside++;
    if (busy) poll_command();
    else if ($urandom_range(7) == 0) start_command();

    // Let the last command end before the final checks
    if (n + 1 < requests) return;
    waited = 0;
    while (busy && waited < 100) begin
      idle(200);
      poll_command();
      waited++;
    end
    expect_true(!busy, $sformatf("%s: command op %0d scope %0d still busy at the end", name, command_op, command_scope));
    take_dropped();
    for (int unsigned op = AKG_SLC_MAINT_OP_CLEAN; op <= AKG_SLC_MAINT_OP_CLEAN_INVALIDATE; op++) begin
      akg_report::info($sformatf("%s: op %0d ran %0d times by range, %0d by set and way, %0d by partition", name, op,
                                 started[op][0], started[op][1], started[op][2]));
      for (int unsigned scope = 0; scope < 3; scope++)
        expect_true(started[op][scope] != 0, $sformatf("%s: op %0d never ran with scope %0d", name, op, scope));
    end
    akg_report::info($sformatf("%s: %0d commands completed, %0d ways invalidated by their steps, %0d dirty lines dropped, %0d requests sent beside a command",
                               name, completed, model.step_invalidations, dropped, beside));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_repl_maint_test(string name, akg_env env);
  akg_test_repl_predict_maint repl_predict_maint;
  case (name)
    "repl_predict_maint": begin repl_predict_maint = new(env); return repl_predict_maint; end
    default: return null;
  endcase
endfunction
