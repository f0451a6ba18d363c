// Test base and burst builders

class akg_test;
  akg_env env;
  string name = "base";
  int unsigned next_id = 0;

  function new(akg_env env);
    this.env = env;
  endfunction

  // Reset the slice and wait for its initialization
  virtual task start_up();
    env.reset();
    env.wait_ready();
  endtask

  virtual task body();
  endtask

  function akg_axi_burst make(bit write, bit [39:0] addr, int unsigned len = 1, int unsigned size = 5,
                              bit [1:0] burst = BURST_INCR, int id = -1, int part = -1);
    akg_axi_burst b;
    b = new();
    b.write = write;
    b.addr = addr;
    b.len = 8'(len);
    b.size = 3'(size);
    b.burst = burst;
    b.id = id < 0 ? 8'($urandom) : 8'(id);
    b.user = part < 0 ? 5'($urandom_range(env.parts - 1)) : 5'(part);
    if (write) akg_fill_write(b);
    return b;
  endfunction

  // Read or write one whole line in two beats
  function akg_axi_burst line_op(bit write, bit [39:0] addr, int id = -1, int part = -1);
    return make(write, {addr[39:6], 6'd0}, 1, 5, BURST_INCR, id, part);
  endfunction

  // Build a legal burst of random type and size inside the window of lines
  function akg_axi_burst random_burst(bit write, bit [39:0] base, int unsigned window_lines, int unsigned max_len = 16);
    akg_axi_burst b;
    int unsigned kind;
    int unsigned size;
    int unsigned len;
    bit [39:0] addr;
    int unsigned wrap_lens[4] = '{1, 3, 7, 15};
    b = new();
    b.write = write;
    kind = $urandom_range(9);
    size = $urandom_range(9) < 6 ? 5 : $urandom_range(4);
    addr = base + 40'($urandom_range(window_lines * 64 - 1));
    if (kind < 2) begin
      b.burst = BURST_FIXED;
      len = $urandom_range(max_len < 16 ? max_len - 1 : 15);
    end else if (kind < 4) begin
      b.burst = BURST_WRAP;
      len = wrap_lens[$urandom_range(3)];
      addr = (addr >> size) << size;
    end else begin
      b.burst = BURST_INCR;
      len = $urandom_range(max_len - 1);
      if ($urandom_range(3) == 0) len = $urandom_range(3);
    end
    b.len = 8'(len);
    b.size = 3'(size);
    b.addr = addr;

    // Pull an INCR burst back inside its 4 KB page
    if (b.burst == BURST_INCR) begin
      while (b.crosses_4k()) b.addr = b.addr - 40'(64);
    end
    b.id = 8'($urandom);
    b.user = 5'($urandom_range(env.parts - 1));
    if (write && $urandom_range(9) == 0) b.user = {2'($urandom_range(env.parts - 1)), 1'b1, b.user[1:0]};
    if (write) akg_fill_write(b, $urandom_range(1) ? 100 : 70);
    return b;
  endfunction

  // Build a malformed burst of the given kind
  function akg_axi_burst malformed(bit write, akg_bad_e kind, bit [39:0] base);
    akg_axi_burst b;
    b = make(write, base, 1, 5, BURST_INCR);
    case (kind)
      BAD_CROSS_4K: begin
        b.addr = {base[39:12], 12'hFC0};
        b.len = 8'($urandom_range(7, 2));
      end
      BAD_WRAP_LEN: begin
        b.burst = BURST_WRAP;
        b.len = 8'($urandom_range(1) ? 2 : 4);
      end
      BAD_WRAP_ALIGN: begin
        b.burst = BURST_WRAP;
        b.len = 3;
        b.size = 3'($urandom_range(5, 1));
        b.addr = base + 1;
      end
      BAD_BURST_RSVD: b.burst = 2'b11;
      BAD_OVERSIZE: begin
        b.size = 3'($urandom_range(7, 6));
        b.len = 0;
      end
      BAD_FIXED_LONG: begin
        b.burst = BURST_FIXED;
        b.len = 8'($urandom_range(31, 16));
      end
      BAD_PART: b.user = 5'(env.parts + $urandom_range(3 - env.parts));
      BAD_STASH_PART: b.user = {2'(env.parts + $urandom_range(3 - env.parts)), 1'b1, 2'd0};
      default: ;
    endcase
    b.bad = kind;
    if (write) begin
      akg_fill_write(b);
      if (kind == BAD_WLAST_EARLY) begin
        // End the data early, which AXI takes as the end of the burst
        int unsigned keep;
        b.len = 3;
        akg_fill_write(b);
        keep = $urandom_range(3, 1);
        while (b.wdata.size() > keep) begin
          void'(b.wdata.pop_back());
          void'(b.wstrb.pop_back());
          void'(b.wlast.pop_back());
        end
        b.wlast[keep - 1] = 1;
      end
      if (kind == BAD_WLAST_LATE) begin
        // Send extra beats past AWLEN, with WLAST on the final one
        b.wlast[b.len] = 0;
        for (int i = $urandom_range(3, 1); i > 0; i--) begin
          b.wdata.push_back({8{$urandom}});
          b.wstrb.push_back('1);
          b.wlast.push_back(i == 1);
        end
      end
    end
    return b;
  endfunction

  function void send(akg_axi_burst b);
    env.axi.send(b);
  endfunction

  // Send a burst and wait for its response
  task run_one(akg_axi_burst b);
    env.axi.send(b);
    env.axi.wait_done(b, 50000);
  endtask

  // Make one APB transfer whose setup phase is sampled at the release edge, and check that PREADY
  // comes at the next edge. Call it straight after env.reset().
  task apb_first_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata, output bit slverr);
    if (write) env.apb.write(addr, wdata, slverr);
    else env.apb.read(addr, rdata, slverr);
    if (env.apb.setup_cycle == env.release_cycle && env.apb.done_cycle == env.release_cycle + 1) akg_report::pass();
    else
      akg_report::fail($sformatf("APB %s of %03h after reset: setup %0d and PREADY %0d cycles after release, expected 0 and 1",
                                 write ? "write" : "read", addr, env.apb.setup_cycle - env.release_cycle,
                                 env.apb.done_cycle - env.release_cycle));
  endtask

  // Check that a request was presented in the first cycle after reset and taken only after the walk
  function void check_after_reset(akg_axi_burst b, string what);
    if (b.present_cycle != env.release_cycle)
      akg_report::fail($sformatf("%s: %s presented %0d cycles after release, expected at the release edge", what,
                                 b.describe(), b.present_cycle - env.release_cycle));
    else if (b.write && b.data_present_cycle != env.release_cycle)
      akg_report::fail($sformatf("%s: first W beat of %s presented %0d cycles after release, expected at the release edge",
                                 what, b.describe(), b.data_present_cycle - env.release_cycle));
    else if (!b.done)
      akg_report::fail($sformatf("%s: %s presented after reset never completed", what, b.describe()));
    else if (b.addr_cycle < env.release_cycle + env.init_walk)
      akg_report::fail($sformatf("%s: %s accepted %0d cycles after release, before the %0d-cycle initialization walk",
                                 what, b.describe(), b.addr_cycle - env.release_cycle, env.init_walk));
    else if (b.write ? b.bresp != RESP_OKAY : (b.rresp[0] != RESP_OKAY || b.rresp[$] != RESP_OKAY))
      akg_report::fail($sformatf("%s: %s presented after reset answered with an error", what, b.describe()));
    else akg_report::pass();
  endfunction

  task idle(int unsigned cycles);
    repeat (cycles) @(env.sys.cb);
  endtask

  // Print a measurement against its target and fail the run when it is missed
  function void measure(string what, real figure, real target, bit at_least, string unit);
    bit met;
    string relation;
    string verdict;
    met = at_least ? figure >= target : figure <= target;
    if (at_least) relation = "at least";
    else relation = "at most";
    if (met) verdict = "met";
    else verdict = "MISSED";
    $display("make test: %s %0.2f %s (target %s %0.2f) %s", what, figure, unit, relation, target, verdict);
    if (met) akg_report::pass();
    else akg_report::fail($sformatf("%s: %0.2f %s, target MISSED (%s %0.2f)", what, figure, unit, relation, target));
  endfunction
endclass
