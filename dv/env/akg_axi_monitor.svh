// AXI monitor for the slice port

virtual class akg_axi_listener;
  virtual function void read_accepted(akg_axi_burst b);
  endfunction
  virtual function void read_done(akg_axi_burst b);
  endfunction
  virtual function void write_accepted(akg_axi_burst b);
  endfunction
  virtual function void write_data_done(akg_axi_burst b);
  endfunction
  virtual function void write_done(akg_axi_burst b);
  endfunction
  virtual function void tick(longint unsigned cycle);
  endfunction
endclass

class akg_axi_monitor;
  virtual akg_s_axi_if vif;
  akg_axi_listener listeners[$];

  akg_axi_burst read_open[$];
  akg_axi_burst write_wait_data[$];
  akg_axi_burst write_open[$];
  bit [255:0] early_data[$];
  bit [31:0] early_strb[$];
  bit early_last[$];

  function new(virtual akg_s_axi_if vif);
    this.vif = vif;
  endfunction

  function void subscribe(akg_axi_listener listener);
    listeners.push_back(listener);
  endfunction

  function void flush();
    read_open.delete();
    write_wait_data.delete();
    write_open.delete();
    early_data.delete();
    early_strb.delete();
    early_last.delete();
  endfunction

  function int unsigned outstanding();
    return read_open.size() + write_open.size();
  endfunction

  task run();
    fork
      sample_loop();
    join_none
  endtask

  local task sample_loop();
    longint unsigned now;
    bit reset_reported;
    logic was_reset;
    forever begin
      @(vif.mon_cb);
      now = vif.mon_cb.cycle;

      // Reset is synchronous, so the outputs are known low only once an edge has seen rst_n low,
      // and they stay low through the cycle that ends at the first edge that samples it high
      if (was_reset === 1'b1) begin
        if ({vif.mon_cb.arready, vif.mon_cb.awready, vif.mon_cb.wready, vif.mon_cb.rvalid, vif.mon_cb.bvalid} !== 5'b0) begin
          if (!reset_reported)
            akg_report::fail($sformatf("s_axi READY or VALID output not low in reset (cycle %0d)", now));
          reset_reported = 1;
        end
      end
      was_reset = !vif.mon_cb.rst_n;
      if (!vif.mon_cb.rst_n) continue;
      reset_reported = 0;
      sample_ar(now);
      sample_aw(now);
      sample_w(now);
      sample_r(now);
      sample_b(now);
      foreach (listeners[i]) listeners[i].tick(now);
    end
  endtask

  local function void sample_ar(longint unsigned now);
    akg_axi_burst b;
    if (!(vif.mon_cb.arvalid && vif.mon_cb.arready)) return;
    b = new();
    b.write = 0;
    b.id = vif.mon_cb.arid;
    b.addr = vif.mon_cb.araddr;
    b.len = vif.mon_cb.arlen;
    b.size = vif.mon_cb.arsize;
    b.burst = vif.mon_cb.arburst;
    b.user = {3'b000, vif.mon_cb.aruser};
    b.accepted = 1;
    b.addr_cycle = now;
    read_open.push_back(b);
    foreach (listeners[i]) listeners[i].read_accepted(b);
  endfunction

  local function void sample_aw(longint unsigned now);
    akg_axi_burst b;
    if (!(vif.mon_cb.awvalid && vif.mon_cb.awready)) return;
    b = new();
    b.write = 1;
    b.id = vif.mon_cb.awid;
    b.addr = vif.mon_cb.awaddr;
    b.len = vif.mon_cb.awlen;
    b.size = vif.mon_cb.awsize;
    b.burst = vif.mon_cb.awburst;
    b.user = vif.mon_cb.awuser;
    b.accepted = 1;
    b.addr_cycle = now;
    write_open.push_back(b);
    write_wait_data.push_back(b);
    foreach (listeners[i]) listeners[i].write_accepted(b);
    take_early_beats(now);
  endfunction

  // Frame write data by WLAST, as AXI does, so an early WLAST ends its burst
  local function void take_early_beats(longint unsigned now);
    akg_axi_burst b;
    bit last;
    while (write_wait_data.size() != 0 && early_data.size() != 0) begin
      b = write_wait_data[0];
      last = early_last.pop_front();
      b.wdata.push_back(early_data.pop_front());
      b.wstrb.push_back(early_strb.pop_front());
      b.wlast.push_back(last);
      if (last) begin
        b.data_complete = 1;
        b.data_cycle = now;
        void'(write_wait_data.pop_front());
        foreach (listeners[i]) listeners[i].write_data_done(b);
      end
    end
  endfunction

  local function void sample_w(longint unsigned now);
    if (!(vif.mon_cb.wvalid && vif.mon_cb.wready)) return;
    if (write_wait_data.size() == 0) akg_report::fail("W beat accepted ahead of its AW");
    early_data.push_back(vif.mon_cb.wdata);
    early_strb.push_back(vif.mon_cb.wstrb);
    early_last.push_back(vif.mon_cb.wlast);
    take_early_beats(now);
  endfunction

  local function void sample_r(longint unsigned now);
    akg_axi_burst b;
    int index;
    if (!(vif.mon_cb.rvalid && vif.mon_cb.rready)) return;
    index = -1;
    foreach (read_open[i]) begin
      if (read_open[i].id == vif.mon_cb.rid) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      akg_report::fail($sformatf("R beat with RID %02h and no read outstanding on that ID", vif.mon_cb.rid));
      return;
    end
    b = read_open[index];
    b.rdata.push_back(vif.mon_cb.rdata);
    b.rresp.push_back(vif.mon_cb.rresp);
    b.beat_cycle.push_back(now);
    if (vif.mon_cb.rlast != (b.rdata.size() == b.beats()))
      akg_report::fail($sformatf("RLAST %0d on beat %0d of %s", vif.mon_cb.rlast, b.rdata.size() - 1, b.describe()));
    if (vif.mon_cb.rlast || b.rdata.size() == b.beats()) begin
      b.done = 1;
      b.done_cycle = now;
      read_open.delete(index);
      foreach (listeners[i]) listeners[i].read_done(b);
    end
  endfunction

  local function void sample_b(longint unsigned now);
    akg_axi_burst b;
    int index;
    if (!(vif.mon_cb.bvalid && vif.mon_cb.bready)) return;
    index = -1;
    foreach (write_open[i]) begin
      if (write_open[i].id == vif.mon_cb.bid) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      akg_report::fail($sformatf("B response with BID %02h and no write outstanding on that ID", vif.mon_cb.bid));
      return;
    end
    b = write_open[index];
    if (!b.data_complete)
      akg_report::fail($sformatf("B response before the last write beat of %s", b.describe()));
    b.bresp = vif.mon_cb.bresp;
    b.done = 1;
    b.done_cycle = now;
    write_open.delete(index);
    foreach (listeners[i]) listeners[i].write_done(b);
  endfunction
endclass
