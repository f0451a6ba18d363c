// Testbench environment

class akg_env;
  int unsigned ways;
  int unsigned sets;
  int unsigned mshrs;
  int unsigned wbufs;
  int unsigned parts;

  virtual akg_sys_if sys;
  virtual akg_s_axi_if s_vif;
  akg_axi_driver axi;
  akg_axi_monitor monitor;
  akg_mem_model mem;
  akg_scoreboard scoreboard;
  akg_apb_driver apb;
  akg_apb_monitor apb_monitor;

  longint unsigned init_cycles;

  // Cycle count sampled at the release edge, the first edge that sees rst_n high after the last reset
  longint unsigned release_cycle;

  // Initialization walk of the build, in cycles after reset
  longint unsigned init_walk;

  function new(virtual akg_sys_if sys, virtual akg_s_axi_if s_vif, virtual akg_m_axi_if m_vif,
               virtual akg_apb_if apb_vif, int unsigned ways, int unsigned sets, int unsigned mshrs,
               int unsigned wbufs, int unsigned parts);
    this.sys = sys;
    this.s_vif = s_vif;
    this.ways = ways;
    this.sets = sets;
    this.mshrs = mshrs;
    this.wbufs = wbufs;
    this.parts = parts;
    init_walk = ways == 16 ? 32768 : 8192;
    axi = new(s_vif);
    monitor = new(s_vif);
    mem = new(m_vif);
    scoreboard = new(mem, parts);
    scoreboard.s_vif = s_vif;
    monitor.subscribe(scoreboard);
    apb = new(apb_vif);
    apb_monitor = new(apb_vif);
  endfunction

  task start();
    apb.init();
    axi.run();
    monitor.run();
    mem.run();
    apb_monitor.run();
  endtask

  // Hold reset for the given cycles and drop everything in flight. The task returns one edge
  // before rst_n is driven high, so that a caller's requests and APB transfer are driven in the
  // same cycle as the release and are sampled at the release edge.
  task reset(int unsigned cycles = 8);
    axi.hold = 1;
    sys.cb.rst_n <= 0;

    // Drop the valids with reset, as AXI requires of a manager
    s_vif.drv_cb.arvalid <= 0;
    s_vif.drv_cb.awvalid <= 0;
    s_vif.drv_cb.wvalid <= 0;
    repeat (2) @(sys.cb);
    axi.flush();
    monitor.flush();
    repeat (cycles > 1 ? cycles - 1 : 0) @(sys.cb);
    scoreboard.resync();

    // Release at the next edge and let the driver present requests from that edge
    release_cycle = sys.cb.cycle + 2;
    axi.start_cycle = release_cycle - 1;
    axi.hold = 0;
    fork
      begin
        @(sys.cb);
        sys.cb.rst_n <= 1;
      end
    join_none
  endtask

  // Wait until the slice takes requests, which it does not before its arrays are initialized
  task wait_ready(longint unsigned limit = 0);
    longint unsigned start;
    start = sys.cb.cycle;
    if (limit == 0) limit = longint'(sets) * ways + 2000;
    while (!(s_vif.arready && s_vif.awready)) begin
      @(sys.cb);
      if (sys.cb.cycle - start > limit) begin
        akg_report::fail($sformatf("slice not ready %0d cycles after reset", limit));
        return;
      end
    end
    init_cycles = sys.cb.cycle - start;
    akg_report::info($sformatf("slice ready %0d cycles after reset", init_cycles));
  endtask

  // Wait until every request has completed and memory is quiet
  task drain(longint unsigned limit = 200000);
    longint unsigned start;
    start = sys.cb.cycle;
    while (axi.pending() != 0 || scoreboard.outstanding() != 0) begin
      @(sys.cb);
      if (sys.cb.cycle - start > limit) begin
        akg_report::fail($sformatf("%0d requests still open after %0d cycles (memory %s, %0d reads and %0d writes answered)",
                                   scoreboard.outstanding(), limit, mem.idle() ? "idle" : "busy", mem.reads_done,
                                   mem.writes_done));
        return;
      end
    end
    repeat (20) @(sys.cb);
  endtask

  function void finish();
    scoreboard.final_check();
    akg_report::summary();
  endfunction

  // Address of a tag and set, for building set conflicts
  function bit [39:0] line_addr(longint unsigned tag, int unsigned set);
    return 40'((tag * sets + set) * 64);
  endfunction

  function int unsigned set_of(bit [39:0] addr);
    return int'((addr >> 6) % sets);
  endfunction
endclass
