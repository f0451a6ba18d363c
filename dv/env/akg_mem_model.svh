// Memory subordinate model for the manager port

class akg_mem_op;
  bit [5:0] id;
  bit [33:0] line;
  bit [1:0] resp;
  bit [511:0] data;
  bit [63:0] strb;
  bit poison;
  int unsigned beats;
  int unsigned count;
  longint unsigned next_beat;
  longint unsigned start_cycle;
  longint unsigned due;
endclass

typedef struct {
  bit [33:0] line;
  longint unsigned cycle;
  bit [1:0] resp;
  bit [63:0] strb;
  bit [511:0] data;
} akg_mem_event_t;

class akg_mem_model;
  virtual akg_m_axi_if vif;

  bit [511:0] image[bit [33:0]];
  bit poison[bit [33:0]];

  // Latency range from the address handshake, overridden by fixed_latency
  int unsigned min_latency = 8;
  int unsigned max_latency = 60;
  int unsigned fixed_latency = 0;

  // Latency range of B from the last W beat, which takes the range above while b_max_latency is 0
  int unsigned b_min_latency = 0;
  int unsigned b_max_latency = 0;

  // Backpressure in percent
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_gap_pct = 0;

  // Idle cycles between the beats of one read, to keep a fetch half done
  int unsigned r_beat_gap = 0;
  int unsigned b_gap_pct = 0;
  bit interleave = 0;

  // Hold back responses that have not started
  bit hold_reads = 0;
  bit hold_writes = 0;

  // Error injection, by rate in percent or by line
  int unsigned r_error_pct = 0;
  int unsigned b_error_pct = 0;
  bit [1:0] r_error_line[bit [33:0]];
  bit [1:0] b_error_line[bit [33:0]];

  // Writes of a line that b_error_line refuses before memory takes them again, when listed
  int unsigned b_error_times[bit [33:0]];

  // Events for the scoreboard and the tests
  akg_mem_event_t fetches[$];
  akg_mem_event_t fetch_errors[$];
  akg_mem_event_t write_errors[$];
  akg_mem_event_t writes[$];
  int unsigned reads_done = 0;
  int unsigned writes_done = 0;

  // Front write line operations by line, kept by the scoreboard. A write of a line to memory
  // needs one of them accepted since the line's last write or open at that write, one still
  // open, or a refusal of that last write, so one eviction written twice is caught. A write with every strobe clear needs an
  // open front write that strobes nothing in the line.
  int unsigned front_new[bit [33:0]];
  int unsigned front_open[bit [33:0]];
  int unsigned front_blank[bit [33:0]];
  bit refused_last[bit [33:0]];
  bit check_write_backs = 1;
  int unsigned blank_writes = 0;
  int unsigned repeated_writes = 0;

  local akg_mem_op read_queue[$];
  local akg_mem_op write_queue[$];
  local akg_mem_op write_wait_data[$];
  local bit [255:0] early_data[$];
  local bit [31:0] early_strb[$];
  local bit early_last[$];
  local akg_mem_op r_current;
  local bit r_valid;
  local akg_mem_op b_current;
  local bit b_valid;
  local bit ar_ready;
  local bit aw_ready;
  local bit w_ready;

  function new(virtual akg_m_axi_if vif);
    this.vif = vif;
  endfunction

  function bit [511:0] peek(bit [33:0] line);
    return image.exists(line) ? image[line] : akg_initial_line(line);
  endfunction

  function void poke(bit [33:0] line, bit [511:0] value);
    image[line] = value;
  endfunction

  function void front_write_accepted(bit [33:0] line, int unsigned ops);
    front_new[line] = (front_new.exists(line) ? front_new[line] : 0) + ops;
    front_open[line] = (front_open.exists(line) ? front_open[line] : 0) + ops;
  endfunction

  function void front_write_done(bit [33:0] line, int unsigned ops);
    if (!front_open.exists(line)) return;
    front_open[line] = front_open[line] > ops ? front_open[line] - ops : 0;
  endfunction

  function void front_blank_open(bit [33:0] line, bit done);
    if (!done) front_blank[line] = (front_blank.exists(line) ? front_blank[line] : 0) + 1;
    else if (front_blank.exists(line) && front_blank[line] > 0) front_blank[line]--;
  endfunction

  // Forget the front writes, because none survives a reset
  function void forget_front_writes();
    front_new.delete();
    front_open.delete();
    front_blank.delete();
    refused_last.delete();
  endfunction

  function bit idle();
    return read_queue.size() == 0 && write_queue.size() == 0 && write_wait_data.size() == 0 && !r_valid && !b_valid;
  endfunction

  task run();
    fork
      main_loop();
    join_none
  endtask

  local function bit roll(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  local function longint unsigned latency();
    if (fixed_latency != 0) return fixed_latency;
    return $urandom_range(max_latency, min_latency);
  endfunction

  // Answer a read of a poisoned line with SLVERR, as the memory controller does
  local function bit [1:0] pick_error(bit [33:0] line, bit is_write);
    if (!is_write && r_error_line.exists(line)) return r_error_line[line];
    if (is_write && b_error_line.exists(line) && !(b_error_times.exists(line) && b_error_times[line] == 0)) begin
      if (b_error_times.exists(line)) b_error_times[line]--;
      return b_error_line[line];
    end
    if (!is_write && poison.exists(line) && poison[line]) return RESP_SLVERR;
    if (roll(is_write ? b_error_pct : r_error_pct)) return $urandom_range(1) ? RESP_SLVERR : RESP_DECERR;
    return RESP_OKAY;
  endfunction

  // Check that the manager sends only whole-line INCR bursts of two 32-byte beats
  local function void check_request(string channel, bit [39:0] addr, bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    if (len != 1 || size != 5 || burst != BURST_INCR || addr[5:0] != 0)
      akg_report::fail($sformatf("manager %s addr=%010h len=%0d size=%0d burst=%0d is not a line-aligned INCR of two 32-byte beats",
                                 channel, addr, len, size, burst));
    else akg_report::pass();
  endfunction

  local function void reset_state();
    read_queue.delete();
    write_queue.delete();
    write_wait_data.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
    r_current = null;
    b_current = null;
    r_valid = 0;
    b_valid = 0;
    ar_ready = 0;
    aw_ready = 0;
    w_ready = 0;
    vif.mem_cb.arready <= 0;
    vif.mem_cb.awready <= 0;
    vif.mem_cb.wready <= 0;
    vif.mem_cb.rvalid <= 0;
    vif.mem_cb.bvalid <= 0;
  endfunction

  local task main_loop();
    longint unsigned now;
    bit reset_reported;
    bit ready_reported;
    logic was_reset;
    vif.arready = 0;
    vif.awready = 0;
    vif.wready = 0;
    vif.rvalid = 0;
    vif.bvalid = 0;
    reset_state();
    forever begin
      @(vif.mem_cb);
      now = vif.mem_cb.cycle;

      // Outputs are undefined before the first edge that sees rst_n low, low from that edge
      // through the cycle that ends at the release edge, and RREADY and BREADY are high after it
      if (was_reset === 1'b1) begin
        if ({vif.mem_cb.arvalid, vif.mem_cb.awvalid, vif.mem_cb.wvalid, vif.mem_cb.rready, vif.mem_cb.bready} !== 5'b0) begin
          if (!reset_reported) akg_report::fail($sformatf("m_axi VALID or READY output not low in reset (cycle %0d)", now));
          reset_reported = 1;
        end
      end else if (was_reset === 1'b0 && vif.mem_cb.rst_n) begin
        if ({vif.mem_cb.rready, vif.mem_cb.bready} !== 2'b11 && !ready_reported) begin
          akg_report::fail($sformatf("m_axi RREADY or BREADY low outside reset (cycle %0d)", now));
          ready_reported = 1;
        end
      end
      was_reset = !vif.mem_cb.rst_n;
      if (!vif.mem_cb.rst_n) begin
        reset_state();
        continue;
      end
      reset_reported = 0;
      take_ar(now);
      take_aw(now);
      take_w(now);
      step_r(now);
      step_b(now);
      ar_ready = roll(ar_ready_pct);
      aw_ready = roll(aw_ready_pct);
      w_ready = roll(w_ready_pct);
      vif.mem_cb.arready <= ar_ready;
      vif.mem_cb.awready <= aw_ready;
      vif.mem_cb.wready <= w_ready;
    end
  endtask

  // Snapshot the line at the address handshake, so a read that passes an older write sees stale data
  local function void take_ar(longint unsigned now);
    akg_mem_op op;
    if (!(ar_ready && vif.mem_cb.arvalid)) return;
    check_request("AR", vif.mem_cb.araddr, vif.mem_cb.arlen, vif.mem_cb.arsize, vif.mem_cb.arburst);

    // The manager keeps one read per ID and never reads a line it is still writing
    foreach (read_queue[i])
      if (read_queue[i].id == vif.mem_cb.arid)
        akg_report::fail($sformatf("manager AR with ARID %0d while a read with that ID is outstanding", vif.mem_cb.arid));
    foreach (write_wait_data[i])
      if (write_wait_data[i].line == vif.mem_cb.araddr[39:6])
        akg_report::fail($sformatf("manager AR of line %09h while a write of it is outstanding", vif.mem_cb.araddr[39:6]));
    foreach (write_queue[i])
      if (write_queue[i].line == vif.mem_cb.araddr[39:6])
        akg_report::fail($sformatf("manager AR of line %09h while a write of it is outstanding", vif.mem_cb.araddr[39:6]));
    op = new();
    op.id = vif.mem_cb.arid;
    op.line = vif.mem_cb.araddr[39:6];
    op.beats = int'(vif.mem_cb.arlen) + 1;
    op.resp = pick_error(op.line, 0);
    if (op.resp == RESP_OKAY) op.data = peek(op.line);
    else for (int w = 0; w < 16; w++) op.data[w*32+:32] = $urandom;
    op.start_cycle = now;
    op.due = now + latency();
    read_queue.push_back(op);
    fetches.push_back('{op.line, now, op.resp, '0, '0});
  endfunction

  local function void take_aw(longint unsigned now);
    akg_mem_op op;
    if (!(aw_ready && vif.mem_cb.awvalid)) return;
    check_request("AW", vif.mem_cb.awaddr, vif.mem_cb.awlen, vif.mem_cb.awsize, vif.mem_cb.awburst);
    foreach (write_wait_data[i])
      if (write_wait_data[i].id == vif.mem_cb.awid)
        akg_report::fail($sformatf("manager AW with AWID %0d while a write with that ID is outstanding", vif.mem_cb.awid));
    foreach (write_queue[i])
      if (write_queue[i].id == vif.mem_cb.awid)
        akg_report::fail($sformatf("manager AW with AWID %0d while a write with that ID is outstanding", vif.mem_cb.awid));
    op = new();
    op.id = vif.mem_cb.awid;
    op.line = vif.mem_cb.awaddr[39:6];
    op.beats = int'(vif.mem_cb.awlen) + 1;
    op.poison = vif.mem_cb.awuser;
    op.start_cycle = now;
    check_repeat(op.line, op.poison, now);
    write_wait_data.push_back(op);
    attach_beats(now);
  endfunction

  local function void take_w(longint unsigned now);
    if (!(w_ready && vif.mem_cb.wvalid)) return;
    early_data.push_back(vif.mem_cb.wdata);
    early_strb.push_back(vif.mem_cb.wstrb);
    early_last.push_back(vif.mem_cb.wlast);
    attach_beats(now);
  endfunction

  local function void attach_beats(longint unsigned now);
    akg_mem_op op;
    bit last;
    while (write_wait_data.size() != 0 && early_data.size() != 0) begin
      op = write_wait_data[0];
      last = early_last.pop_front();
      if (op.count < 2) begin
        op.data[op.count*256+:256] = early_data.pop_front();
        op.strb[op.count*32+:32] = early_strb.pop_front();
      end else begin
        void'(early_data.pop_front());
        void'(early_strb.pop_front());
      end
      if (last != (op.count == op.beats - 1))
        akg_report::fail($sformatf("manager WLAST %0d on beat %0d of line %09h", last, op.count, op.line));
      op.count++;
      if (op.count == op.beats) begin
        void'(write_wait_data.pop_front());
        check_blank(op, now);
        op.resp = pick_error(op.line, 1);
        op.due = now + (b_max_latency != 0 ? $urandom_range(b_max_latency, b_min_latency) : latency());
        write_queue.push_back(op);
      end
    end
  endfunction

  // Flag a second write of a line that no front write or refusal accounts for
  local function void check_repeat(bit [33:0] line, bit poison, longint unsigned now);
    bit allowed;
    if (!check_write_backs) return;
    allowed = (front_new.exists(line) && front_new[line] > 0) || (front_open.exists(line) && front_open[line] > 0) ||
              (refused_last.exists(line) && refused_last[line]);

    // Keep a license for each write still open, which may be applied after this write
    front_new[line] = front_open.exists(line) ? front_open[line] : 0;
    refused_last[line] = 0;
    if (allowed) return;
    repeated_writes++;
    akg_report::fail($sformatf("manager wrote line %09h again (poison %0d, cycle %0d) with no front write of it since its last write and no refusal of that write",
                               line, poison, now));
  endfunction

  // Flag a write that strobes no byte, unless an open front write strobes none of the line
  local function void check_blank(akg_mem_op op, longint unsigned now);
    if (!check_write_backs || op.strb != '0) return;
    if (front_blank.exists(op.line) && front_blank[op.line] > 0) return;
    blank_writes++;
    akg_report::fail($sformatf("manager wrote line %09h with every strobe clear (poison %0d, cycle %0d)", op.line,
                               op.poison, now));
  endfunction

  // Choose the oldest due read of an ID, at random across IDs
  local function akg_mem_op choose(ref akg_mem_op ops[$], input longint unsigned now);
    akg_mem_op candidates[$];
    bit seen[bit [5:0]];
    foreach (ops[i]) begin
      if (seen.exists(ops[i].id)) continue;
      seen[ops[i].id] = 1;
      if (ops[i].due <= now + 1) candidates.push_back(ops[i]);
    end
    if (candidates.size() == 0) return null;
    if (fixed_latency != 0) return candidates[0];
    return candidates[$urandom_range(candidates.size() - 1)];
  endfunction

  local function void remove(ref akg_mem_op ops[$], input akg_mem_op op);
    foreach (ops[i]) begin
      if (ops[i] == op) begin
        ops.delete(i);
        return;
      end
    end
  endfunction

  local function void step_r(longint unsigned now);
    akg_mem_op next;
    if (r_valid && vif.mem_cb.rready) begin
      if (r_current.count == 0 && r_current.resp != RESP_OKAY)
        fetch_errors.push_back('{r_current.line, now, r_current.resp, '1, '0});
      r_current.count++;
      r_current.next_beat = now + r_beat_gap + 1;
      r_valid = 0;
      if (r_current.count == r_current.beats) begin
        remove(read_queue, r_current);
        reads_done++;
        r_current = null;
      end
    end
    if (r_valid) return;

    // Switch to another ID in mid-burst, which AXI4 allows for reads
    if (r_current != null && interleave && roll(30)) begin
      next = choose(read_queue, now);
      if (next != null) r_current = next;
    end
    if (r_current == null) begin
      if (hold_reads) begin
        vif.mem_cb.rvalid <= 0;
        return;
      end
      next = choose(read_queue, now);
      if (next == null || (fixed_latency == 0 && roll(r_gap_pct))) begin
        vif.mem_cb.rvalid <= 0;
        return;
      end
      r_current = next;
    end
    if (r_current.count != 0 && now + 1 < r_current.next_beat) begin
      vif.mem_cb.rvalid <= 0;
      return;
    end
    vif.mem_cb.rid <= r_current.id;
    vif.mem_cb.rdata <= r_current.count < 2 ? r_current.data[r_current.count*256+:256] : '0;
    vif.mem_cb.rresp <= r_current.resp;
    vif.mem_cb.rlast <= (r_current.count == r_current.beats - 1);
    vif.mem_cb.rvalid <= 1;
    r_valid = 1;
  endfunction

  local function void step_b(longint unsigned now);
    akg_mem_op next;
    if (b_valid && vif.mem_cb.bready) begin
      apply_write(b_current, now);
      remove(write_queue, b_current);
      b_current = null;
      b_valid = 0;
    end
    if (b_valid) return;
    if (hold_writes) begin
      vif.mem_cb.bvalid <= 0;
      return;
    end
    next = choose(write_queue, now);
    if (next == null || roll(b_gap_pct)) begin
      vif.mem_cb.bvalid <= 0;
      return;
    end
    b_current = next;
    vif.mem_cb.bid <= next.id;
    vif.mem_cb.bresp <= next.resp;
    vif.mem_cb.bvalid <= 1;
    b_valid = 1;
  endfunction

  // Land the write when its response is sent. An error response writes nothing.
  local function void apply_write(akg_mem_op op, longint unsigned now);
    bit [511:0] value;
    writes_done++;
    if (op.resp != RESP_OKAY) begin
      refused_last[op.line] = 1;
      write_errors.push_back('{op.line, now, op.resp, op.strb, op.data});
      return;
    end
    value = peek(op.line);
    for (int k = 0; k < 64; k++) if (op.strb[k]) value[k*8+:8] = op.data[k*8+:8];
    image[op.line] = value;

    // Keep the poison of a line through a partial write, whose other bytes are still bad
    if (op.strb == '1) poison[op.line] = op.poison;
    else poison[op.line] = op.poison || (poison.exists(op.line) && poison[op.line]);
    writes.push_back('{op.line, now, op.resp, op.strb, op.data});
  endfunction
endclass
