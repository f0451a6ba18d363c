// AXI manager driver for the slice port

class akg_axi_driver;
  virtual akg_s_axi_if vif;

  // Backpressure and pacing, in percent
  int unsigned rready_pct = 100;
  int unsigned bready_pct = 100;
  int unsigned ar_gap_pct = 0;
  int unsigned aw_gap_pct = 0;
  int unsigned w_gap_pct = 0;

  // Zero means no limit
  int unsigned max_reads = 0;
  int unsigned max_writes = 0;

  akg_axi_burst ar_queue[$];
  akg_axi_burst aw_queue[$];
  akg_axi_burst w_queue[$];
  akg_axi_burst read_open[$];
  akg_axi_burst write_open[$];
  bit hold = 1;

  // First cycle whose edge may drive a request, set by a reset so that requests meet the release
  longint unsigned start_cycle = 0;
  int unsigned sent_reads = 0;
  int unsigned sent_writes = 0;

  function new(virtual akg_s_axi_if vif);
    this.vif = vif;
  endfunction

  function void send(akg_axi_burst b);
    if (b.write) begin
      if (b.wdata.size() == 0) akg_fill_write(b);
      aw_queue.push_back(b);
      w_queue.push_back(b);
      sent_writes++;
    end else begin
      ar_queue.push_back(b);
      sent_reads++;
    end
  endfunction

  function int unsigned pending();
    return ar_queue.size() + aw_queue.size() + w_queue.size() + read_open.size() + write_open.size();
  endfunction

  // Drop everything in flight, for a reset
  function void flush();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    read_open.delete();
    write_open.delete();
  endfunction

  task wait_done(akg_axi_burst b, longint unsigned limit = 0);
    longint unsigned start;
    start = vif.cycle;
    while (!b.done) begin
      @(vif.drv_cb);
      if (limit != 0 && vif.cycle - start > limit) begin
        akg_report::fail($sformatf("no completion within %0d cycles: %s", limit, b.describe()));
        return;
      end
    end
  endtask

  task wait_idle(longint unsigned limit = 0);
    longint unsigned start;
    start = vif.cycle;
    while (pending() != 0) begin
      @(vif.drv_cb);
      if (limit != 0 && vif.cycle - start > limit) begin
        akg_report::fail($sformatf("driver still has %0d bursts pending after %0d cycles", pending(), limit));
        return;
      end
    end
  endtask

  task run();
    // Set the clocking block's copies with the pins, as the APB driver does
    vif.arvalid = 0;
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.rready = 0;
    vif.bready = 0;
    vif.awlock = 0;
    vif.arlock = 0;
    vif.drv_cb.arvalid <= 0;
    vif.drv_cb.awvalid <= 0;
    vif.drv_cb.wvalid <= 0;
    vif.drv_cb.rready <= 0;
    vif.drv_cb.bready <= 0;
    vif.drv_cb.awlock <= 0;
    vif.drv_cb.arlock <= 0;
    fork
      ar_loop();
      aw_loop();
      w_loop();
      r_loop();
      b_loop();
    join_none
  endtask

  // Keep every channel quiet in a reset, up to the edge before the release
  local function bit stopped();
    return hold || vif.drv_cb.cycle < start_cycle;
  endfunction

  local function bit roll(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  local task ar_loop();
    akg_axi_burst current;
    forever begin
      @(vif.drv_cb);
      if (stopped()) begin
        current = null;
        vif.drv_cb.arvalid <= 0;
        continue;
      end
      if (current != null && vif.drv_cb.arready) begin
        current.accepted = 1;
        current.addr_cycle = vif.drv_cb.cycle;
        read_open.push_back(current);
        current = null;
      end
      if (current == null && ar_queue.size() != 0 && !roll(ar_gap_pct) &&
          (max_reads == 0 || read_open.size() < max_reads)) begin
        current = ar_queue.pop_front();
        vif.drv_cb.arid <= current.id;
        vif.drv_cb.araddr <= current.addr;
        vif.drv_cb.arlen <= current.len;
        vif.drv_cb.arsize <= current.size;
        vif.drv_cb.arburst <= current.burst;
        vif.drv_cb.arlock <= 0;
        vif.drv_cb.arcache <= 4'b0011;
        vif.drv_cb.arprot <= 0;
        vif.drv_cb.arqos <= 0;
        vif.drv_cb.aruser <= current.user[1:0];
        vif.drv_cb.arvalid <= 1;
        current.present_cycle = vif.drv_cb.cycle + 1;
      end else if (current == null) begin
        vif.drv_cb.arvalid <= 0;
      end
    end
  endtask

  local task aw_loop();
    akg_axi_burst current;
    forever begin
      @(vif.drv_cb);
      if (stopped()) begin
        current = null;
        vif.drv_cb.awvalid <= 0;
        continue;
      end
      if (current != null && vif.drv_cb.awready) begin
        current.accepted = 1;
        current.addr_cycle = vif.drv_cb.cycle;
        write_open.push_back(current);
        current = null;
      end
      if (current == null && aw_queue.size() != 0 && !roll(aw_gap_pct) &&
          (max_writes == 0 || write_open.size() < max_writes)) begin
        current = aw_queue.pop_front();
        vif.drv_cb.awid <= current.id;
        vif.drv_cb.awaddr <= current.addr;
        vif.drv_cb.awlen <= current.len;
        vif.drv_cb.awsize <= current.size;
        vif.drv_cb.awburst <= current.burst;
        vif.drv_cb.awlock <= 0;
        vif.drv_cb.awcache <= 4'b0011;
        vif.drv_cb.awprot <= 0;
        vif.drv_cb.awqos <= 0;
        vif.drv_cb.awuser <= current.user;
        vif.drv_cb.awvalid <= 1;
        current.present_cycle = vif.drv_cb.cycle + 1;
      end else if (current == null) begin
        vif.drv_cb.awvalid <= 0;
      end
    end
  endtask

  // Send write beats in address order, possibly ahead of the address
  local task w_loop();
    akg_axi_burst current;
    int unsigned beat;
    bit driving;
    forever begin
      @(vif.drv_cb);
      if (stopped()) begin
        current = null;
        driving = 0;
        vif.drv_cb.wvalid <= 0;
        continue;
      end
      if (driving && vif.drv_cb.wready) begin
        driving = 0;
        beat++;
        if (beat == current.wdata.size()) begin
          current.data_cycle = vif.drv_cb.cycle;
          void'(w_queue.pop_front());
          current = null;
        end
      end
      if (current == null && w_queue.size() != 0) begin
        current = w_queue[0];
        beat = 0;
      end
      if (!driving && current != null && !roll(w_gap_pct)) begin
        vif.drv_cb.wdata <= current.wdata[beat];
        vif.drv_cb.wstrb <= current.wstrb[beat];
        vif.drv_cb.wlast <= current.wlast[beat];
        vif.drv_cb.wvalid <= 1;
        if (beat == 0) current.data_present_cycle = vif.drv_cb.cycle + 1;
        driving = 1;
      end else if (!driving) begin
        vif.drv_cb.wvalid <= 0;
      end
    end
  endtask

  local task r_loop();
    bit ready;
    forever begin
      @(vif.drv_cb);
      if (stopped()) begin
        ready = 0;
        vif.drv_cb.rready <= 0;
        continue;
      end
      if (ready && vif.drv_cb.rvalid) begin
        foreach (read_open[i]) begin
          if (read_open[i].id == vif.drv_cb.rid) begin
            read_open[i].rdata.push_back(vif.drv_cb.rdata);
            read_open[i].rresp.push_back(vif.drv_cb.rresp);
            read_open[i].beat_cycle.push_back(vif.drv_cb.cycle);
            if (vif.drv_cb.rlast || read_open[i].rdata.size() >= read_open[i].beats()) begin
              read_open[i].done_cycle = vif.drv_cb.cycle;
              read_open[i].done = 1;
              read_open.delete(i);
            end
            break;
          end
        end
      end
      ready = roll(rready_pct);
      vif.drv_cb.rready <= ready;
    end
  endtask

  local task b_loop();
    bit ready;
    forever begin
      @(vif.drv_cb);
      if (stopped()) begin
        ready = 0;
        vif.drv_cb.bready <= 0;
        continue;
      end
      if (ready && vif.drv_cb.bvalid) begin
        foreach (write_open[i]) begin
          if (write_open[i].id == vif.drv_cb.bid) begin
            write_open[i].bresp = vif.drv_cb.bresp;
            write_open[i].done_cycle = vif.drv_cb.cycle;
            write_open[i].done = 1;
            write_open.delete(i);
            break;
          end
        end
      end
      ready = roll(bready_pct);
      vif.drv_cb.bready <= ready;
    end
  endtask
endclass
