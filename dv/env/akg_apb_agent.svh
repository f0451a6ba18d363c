// APB4 driver and monitor

class akg_apb_driver;
  virtual akg_apb_if vif;
  int unsigned timeout = 1000;

  // Cycles of the last transfer's setup phase and of its PREADY
  longint unsigned setup_cycle;
  longint unsigned done_cycle;

  function new(virtual akg_apb_if vif);
    this.vif = vif;
  endfunction

  // Set the pins and the clocking block's copies alike. Verilator drives a clocking output only
  // when its copy changes, and the copy starts from the random initial value of the pin, so a
  // first PSEL of 1 could otherwise be dropped.
  task init();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.pprot = 0;
    vif.drv_cb.psel <= 0;
    vif.drv_cb.penable <= 0;
    vif.drv_cb.pwrite <= 0;
    vif.drv_cb.paddr <= 0;
    vif.drv_cb.pwdata <= 0;
    vif.drv_cb.pstrb <= 0;
    vif.drv_cb.pprot <= 0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    transfer(1, addr, data, strb, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    transfer(0, addr, 0, 0, data, slverr);
  endtask

  local task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
                      output bit slverr);
    int unsigned waited;
    @(vif.drv_cb);
    vif.drv_cb.paddr <= addr;
    vif.drv_cb.pwrite <= write;
    vif.drv_cb.pwdata <= wdata;
    vif.drv_cb.pstrb <= strb;
    vif.drv_cb.pprot <= 0;
    vif.drv_cb.psel <= 1;
    vif.drv_cb.penable <= 0;
    setup_cycle = vif.drv_cb.cycle + 1;
    @(vif.drv_cb);
    vif.drv_cb.penable <= 1;
    waited = 0;
    do begin
      @(vif.drv_cb);
      waited++;
    end while (!vif.drv_cb.pready && waited < timeout);
    if (!vif.drv_cb.pready) akg_report::fail($sformatf("APB transfer to %03h got no PREADY in %0d cycles", addr, timeout));
    done_cycle = vif.drv_cb.cycle;
    rdata = vif.drv_cb.prdata;
    slverr = vif.drv_cb.pslverr;
    vif.drv_cb.psel <= 0;
    vif.drv_cb.penable <= 0;
  endtask
endclass

class akg_apb_transfer;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit [3:0] strb;
  bit slverr;
endclass

class akg_apb_monitor;
  virtual akg_apb_if vif;
  akg_apb_transfer log[$];
  int unsigned keep = 256;

  function new(virtual akg_apb_if vif);
    this.vif = vif;
  endfunction

  task run();
    fork
      sample_loop();
    join_none
  endtask

  local task sample_loop();
    bit was_setup;
    bit reset_reported;
    bit irq_reported;
    logic was_reset;
    akg_apb_transfer t;
    forever begin
      @(vif.mon_cb);

      // Check PREADY from the first edge that saw rst_n low until an edge samples it high
      if (was_reset === 1'b1) begin
        if (vif.mon_cb.pready !== 1'b0) begin
          if (!reset_reported) akg_report::fail($sformatf("s_apb_pready not low in reset (cycle %0d)", vif.mon_cb.cycle));
          reset_reported = 1;
        end

        // IRQ_STATUS and IRQ_ENABLE reset to zero, and irq is registered from them
        if (vif.mon_cb.irq !== 1'b0 && !irq_reported) begin
          akg_report::fail($sformatf("irq not low in reset (cycle %0d)", vif.mon_cb.cycle));
          irq_reported = 1;
        end
      end else if (was_reset === 1'b0 && vif.mon_cb.irq !== 1'b0 && vif.mon_cb.irq !== 1'b1 && !irq_reported) begin
        akg_report::fail($sformatf("irq is %b outside reset (cycle %0d)", vif.mon_cb.irq, vif.mon_cb.cycle));
        irq_reported = 1;
      end
      was_reset = !vif.mon_cb.rst_n;
      if (!vif.mon_cb.rst_n) begin
        was_setup = 0;
        continue;
      end
      reset_reported = 0;
      if (vif.mon_cb.psel && vif.mon_cb.penable && vif.mon_cb.pready) begin
        t = new();
        t.write = vif.mon_cb.pwrite;
        t.addr = vif.mon_cb.paddr;
        t.data = vif.mon_cb.pwrite ? vif.mon_cb.pwdata : vif.mon_cb.prdata;
        t.strb = vif.mon_cb.pstrb;
        t.slverr = vif.mon_cb.pslverr;
        log.push_back(t);
        if (log.size() > keep) void'(log.pop_front());
        akg_report::debug($sformatf("APB %s %03h %08h%s", t.write ? "write" : "read", t.addr, t.data,
                                    t.slverr ? " SLVERR" : ""));
      end
      if (vif.mon_cb.penable && !vif.mon_cb.psel) akg_report::fail("APB PENABLE without PSEL");
      if (vif.mon_cb.psel && vif.mon_cb.penable && !was_setup) akg_report::fail("APB access phase without a setup phase");
      was_setup = vif.mon_cb.psel && !(vif.mon_cb.penable && vif.mon_cb.pready);
    end
  endtask
endclass
