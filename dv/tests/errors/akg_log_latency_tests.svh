// Error log latency

typedef enum int {
  LATENCY_MALFORMED,
  LATENCY_FILL,
  LATENCY_WTHRU,
  LATENCY_WBACK
} akg_latency_kind_e;

class akg_test_error_log_latency extends akg_meet_test;
  localparam int unsigned MEMORY_LATENCY = 20;

  // Edges from the port event to the update of ERR_COUNT, ERR_STATUS and IRQ_STATUS, by kind
  int count_edge[akg_latency_kind_e];
  int capture_edge[akg_latency_kind_e];
  int irq_edge[akg_latency_kind_e];

  // Port event of the last round, as a cycle of the clocking blocks
  longint unsigned event_cycle;

  function new(akg_env env);
    super.new(env);
    name = "error_log_latency";
  endfunction

  function int class_of(akg_latency_kind_e kind);
    case (kind)
      LATENCY_MALFORMED: return MALFORMED;
      LATENCY_FILL: return FILL;
      LATENCY_WTHRU: return WTHRU;
      default: return WBACK;
    endcase
  endfunction

  // Wait for a new entry of a memory event list and return its cycle
  task wait_memory_event(ref akg_mem_event_t events[$], input int unsigned since, bit [33:0] line,
                         output longint unsigned cycle);
    int unsigned waited;
    cycle = 0;
    waited = 0;
    while (cycle == 0 && waited < 5000) begin
      for (int unsigned i = since; i < events.size(); i++) if (events[i].line == line) cycle = events[i].cycle;
      if (cycle == 0) begin
        idle(1);
        waited++;
      end
    end
    if (cycle == 0) akg_report::fail($sformatf("%s: memory event of line %09h never seen", name, line));
  endtask

  // Prepare an event of the kind with APB writes, before anything polls the port
  task prepare_event(akg_latency_kind_e kind);
    if (kind == LATENCY_WTHRU) reg_write(AKG_SLC_GMASK_OFFSET(1), 0);
  endtask

  // Put the slice back once the event has been measured
  task finish_event(akg_latency_kind_e kind);
    if (kind == LATENCY_WTHRU) reg_write(AKG_SLC_GMASK_OFFSET(1), 32'hF >> (4 - env.ways / 4));
    if (kind == LATENCY_WBACK) reg_write(FLT_CLEAR, 32'h10F);
  endtask

  // Cause one event of the kind without touching APB, and set event_cycle to the port handshake
  // it follows: the AR of a malformed read, the first R beat of a refused fetch, the B of a
  // refused write-through, and the second refused B of an eviction
  task cause(akg_latency_kind_e kind);
    akg_axi_burst b;
    bit [39:0] addr;
    int unsigned since;
    addr = fresh_line(fresh_set());
    case (kind)
      LATENCY_MALFORMED: begin
        b = malformed(0, BAD_BURST_RSVD, addr);
        run_one(b);
        event_cycle = b.addr_cycle;
      end
      LATENCY_FILL: begin
        env.mem.r_error_line[addr[39:6]] = RESP_SLVERR;
        since = env.mem.fetch_errors.size();
        b = line_op(0, addr, -1, 0);
        send(b);
        wait_memory_event(env.mem.fetch_errors, since, addr[39:6], event_cycle);
        env.axi.wait_done(b, 5000);
        env.mem.r_error_line.delete(addr[39:6]);
      end
      LATENCY_WTHRU: begin
        env.mem.b_error_line[addr[39:6]] = RESP_SLVERR;
        since = env.mem.write_errors.size();
        b = make(1, addr, 0, 3, BURST_INCR, -1, 1);
        send(b);
        wait_memory_event(env.mem.write_errors, since, addr[39:6], event_cycle);
        env.axi.wait_done(b, 5000);
        env.mem.b_error_line.delete(addr[39:6]);
      end
      default: begin
        write_line(addr);
        env.mem.b_error_line[addr[39:6]] = RESP_SLVERR;
        env.mem.b_error_times[addr[39:6]] = 2;
        since = env.mem.write_errors.size();
        fork
          evict_set(env.set_of(addr));
          begin
            wait_memory_event(env.mem.write_errors, since, addr[39:6], event_cycle);
            wait_memory_event(env.mem.write_errors, since + 1, addr[39:6], event_cycle);
          end
        join
        env.mem.b_error_line.delete(addr[39:6]);
        env.mem.b_error_times.delete(addr[39:6]);
      end
    endcase
  endtask

  // Read a register back to back until the given number of edges after the cause has returned,
  // keeping each read's edge and whether it shows the masked bits
  task poll(bit [11:0] addr, bit [31:0] mask, int unsigned delay, ref bit stop, ref longint unsigned edges[$],
            ref bit shown[$]);
    bit [31:0] value;
    bit slverr;
    idle(delay);
    while (!stop) begin
      env.apb.read(addr, value, slverr);
      edges.push_back(env.apb.done_cycle);
      shown.push_back((value & mask) != 0);
    end
  endtask

  // Bound the first cycle, counted from the port event, in which a register holds the event. A
  // read sampled at edge d shows the value held two cycles earlier. The reads start at each of
  // four phases in turn, because the event comes at a fixed distance from the start.
  task bound_update(akg_latency_kind_e kind, bit [11:0] addr, bit [31:0] mask, string register_name,
                    output int low, output int high);
    longint unsigned edges[$];
    bit shown[$];
    bit stop;
    int distance;
    low = -1000;
    high = 1000;
    for (int round = 0; round < 12; round++) begin
      prepare_event(kind);
      clear_log();
      edges.delete();
      shown.delete();
      stop = 0;
      fork
        begin
          cause(kind);
          idle(16);
          stop = 1;
        end
        poll(addr, mask, round % 4, stop, edges, shown);
      join
      finish_event(kind);
      foreach (edges[i]) begin
        distance = int'(longint'(edges[i]) - longint'(event_cycle));
        if (shown[i] && distance - 2 < high) high = distance - 2;
        if (!shown[i] && distance - 1 > low) low = distance - 1;
      end
    end
    akg_report::info($sformatf("%s: %s reaches %s %0d to %0d cycles after its port event", name, kind.name(),
                               register_name, low, high));
    expect_true(low <= high, $sformatf("%s: %s: reads of %s disagree (update after %0d, since %0d)", name,
                                       kind.name(), register_name, low, high));
  endtask

  // Take the first cycle of IRQ_STATUS.ERROR from the irq pin, which is sampled high two edges
  // after it
  task irq_update(akg_latency_kind_e kind, output int edge_);
    longint unsigned start;
    prepare_event(kind);
    clear_log();
    reg_write(IRQ_ENABLE_ADDR, AKG_SLC_IRQ_ERROR_MASK);
    idle(4);
    start = env.sys.cb.cycle;
    fork
      watch_irq(start, start + 3000);
      cause(kind);
    join
    reg_write(IRQ_ENABLE_ADDR, 0);
    finish_event(kind);
    edge_ = int'(longint'(irq_high) - 2 - longint'(event_cycle));
    expect_true(irq_high != 0, $sformatf("%s: %s: irq never rose", name, kind.name()));
    akg_report::info($sformatf("%s: %s raises irq %0d cycles after its port event", name, kind.name(), edge_ + 1));
  endtask

  // Expect a register's first cycle, counted from the port event, to be known exactly and to
  // equal the expected one
  function void expect_edge(akg_latency_kind_e kind, string register_name, int low, int high, int expected);
    expect_true(low == high && high == expected,
                $sformatf("%s: %s reaches %s %0d to %0d cycles after its port event, expected %0d", name, kind.name(),
                          register_name, low, high, expected));
  endfunction

  // Measure when every register takes each kind of event. A memory model event is recorded at
  // the edge that samples the handshake, one cycle after the handshake cycle m of the Interface
  // chapter, so m+4 there is three cycles here.
  virtual task body();
    bit present;
    int low;
    int high;
    int word;
    int status_edge;
    log_present(present);
    if (!present) return;
    env.mem.fixed_latency = MEMORY_LATENCY;
    clear_log();
    for (int k = LATENCY_MALFORMED; k <= LATENCY_WBACK; k++) begin
      akg_latency_kind_e kind;
      bit from_write;
      kind = akg_latency_kind_e'(k);
      from_write = kind == LATENCY_WTHRU || kind == LATENCY_WBACK;
      word = class_of(kind) / 2;

      // Capture, then IRQ_STATUS, ERR_COUNT and irq, in the Interface chapter's order
      bound_update(kind, ERR_STATUS, AKG_SLC_ERR_STATUS_VALID_MASK, "ERR_STATUS", low, high);
      capture_edge[kind] = high;
      if (from_write) expect_edge(kind, "ERR_STATUS", low, high, 3);
      bound_update(kind, IRQ_STATUS, AKG_SLC_IRQ_ERROR_MASK, "IRQ_STATUS.ERROR", low, high);
      status_edge = high;
      expect_edge(kind, "IRQ_STATUS.ERROR", low, high, capture_edge[kind]);
      bound_update(kind, ERR_COUNT0 + 12'(4 * word), 32'hFFFF << (16 * (class_of(kind) % 2)), "ERR_COUNT", low, high);
      count_edge[kind] = high;
      expect_edge(kind, "ERR_COUNT", low, high, capture_edge[kind] + 1);
      irq_update(kind, irq_edge[kind]);
      expect_true(irq_edge[kind] == status_edge,
                  $sformatf("%s: %s: irq rises %0d cycles after the port event, IRQ_STATUS.ERROR holds it from %0d", name,
                            kind.name(), irq_edge[kind] + 1, status_edge));

      // The second failure of a write-back sets IRQ_STATUS.FLT a cycle ahead of ERROR
      if (kind == LATENCY_WBACK) begin
        bound_update(kind, IRQ_STATUS, AKG_SLC_IRQ_FLT_MASK, "IRQ_STATUS.FLT", low, high);
        expect_edge(kind, "IRQ_STATUS.FLT", low, high, 2);
        reg_write(IRQ_STATUS, AKG_SLC_IRQ_FLT_MASK);
      end
    end
    env.mem.fixed_latency = 0;
    akg_report::info($sformatf("%s: done", name));
  endtask
endclass

// Return the test of the given name, or null
function automatic akg_test akg_create_log_latency_test(string name, akg_env env);
  akg_test_error_log_latency error_log_latency;
  case (name)
    "error_log_latency": begin error_log_latency = new(env); return error_log_latency; end
    default: return null;
  endcase
endfunction
