// Stand-in slice for the environment self-test

`timescale 1ns / 1ps

module akg_selftest_slc #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4
) (
    input  logic clk,
    input  logic rst_n,
    input  logic [7:0] s_axi_awid,
    input  logic [39:0] s_axi_awaddr,
    input  logic [7:0] s_axi_awlen,
    input  logic [2:0] s_axi_awsize,
    input  logic [1:0] s_axi_awburst,
    input  logic s_axi_awlock,
    input  logic [3:0] s_axi_awcache,
    input  logic [2:0] s_axi_awprot,
    input  logic [3:0] s_axi_awqos,
    input  logic [4:0] s_axi_awuser,
    input  logic s_axi_awvalid,
    output logic s_axi_awready,
    input  logic [255:0] s_axi_wdata,
    input  logic [31:0] s_axi_wstrb,
    input  logic s_axi_wlast,
    input  logic s_axi_wvalid,
    output logic s_axi_wready,
    output logic [7:0] s_axi_bid,
    output logic [1:0] s_axi_bresp,
    output logic s_axi_bvalid,
    input  logic s_axi_bready,
    input  logic [7:0] s_axi_arid,
    input  logic [39:0] s_axi_araddr,
    input  logic [7:0] s_axi_arlen,
    input  logic [2:0] s_axi_arsize,
    input  logic [1:0] s_axi_arburst,
    input  logic s_axi_arlock,
    input  logic [3:0] s_axi_arcache,
    input  logic [2:0] s_axi_arprot,
    input  logic [3:0] s_axi_arqos,
    input  logic [1:0] s_axi_aruser,
    input  logic s_axi_arvalid,
    output logic s_axi_arready,
    output logic [7:0] s_axi_rid,
    output logic [255:0] s_axi_rdata,
    output logic [1:0] s_axi_rresp,
    output logic s_axi_rlast,
    output logic s_axi_rvalid,
    input  logic s_axi_rready,
    output logic [5:0] m_axi_arid,
    output logic [39:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    output logic [3:0] m_axi_arqos,
    output logic m_axi_arvalid,
    input  logic m_axi_arready,
    input  logic [5:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [1:0] m_axi_rresp,
    input  logic m_axi_rlast,
    input  logic m_axi_rvalid,
    output logic m_axi_rready,
    output logic [5:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic [3:0] m_axi_awqos,
    output logic m_axi_awuser,
    output logic m_axi_awvalid,
    input  logic m_axi_awready,
    output logic [255:0] m_axi_wdata,
    output logic [31:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input  logic m_axi_wready,
    input  logic [5:0] m_axi_bid,
    input  logic [1:0] m_axi_bresp,
    input  logic m_axi_bvalid,
    output logic m_axi_bready,
    input  logic [11:0] s_apb_paddr,
    input  logic s_apb_psel,
    input  logic s_apb_penable,
    input  logic s_apb_pwrite,
    input  logic [31:0] s_apb_pwdata,
    input  logic [3:0] s_apb_pstrb,
    input  logic [2:0] s_apb_pprot,
    output logic s_apb_pready,
    output logic [31:0] s_apb_prdata,
    output logic s_apb_pslverr,
    output logic irq
);
  import akg_dv_pkg::*;

  localparam int unsigned INIT_CYCLES = SETS * WAYS;

  typedef enum int {
    IDLE,
    FETCH_AR,
    FETCH_R,
    STORE,
    STORE_B
  } state_e;

  // Hold every VALID and READY low from the first reset edge through the release edge
  logic running_q;
  always @(posedge clk) running_q <= rst_n;

  logic s_axi_arready_q;
  logic s_axi_awready_q;
  logic s_axi_wready_q;
  logic s_axi_rvalid_q;
  logic s_axi_bvalid_q;
  logic m_axi_arvalid_q;
  logic m_axi_awvalid_q;
  logic m_axi_wvalid_q;
  logic m_axi_rready_q;
  logic m_axi_bready_q;
  assign s_axi_arready = s_axi_arready_q && running_q;
  assign s_axi_awready = s_axi_awready_q && running_q;
  assign s_axi_wready = s_axi_wready_q && running_q;
  assign s_axi_rvalid = s_axi_rvalid_q && running_q;
  assign s_axi_bvalid = s_axi_bvalid_q && running_q;
  assign m_axi_arvalid = m_axi_arvalid_q && running_q;
  assign m_axi_awvalid = m_axi_awvalid_q && running_q;
  assign m_axi_wvalid = m_axi_wvalid_q && running_q;
  assign m_axi_rready = m_axi_rready_q && running_q;
  assign m_axi_bready = m_axi_bready_q && running_q;

  // Accepted requests and outgoing responses
  akg_axi_burst ar_queue[$];
  akg_axi_burst aw_queue[$];
  bit [255:0] w_data[$];
  bit [31:0] w_strb[$];
  bit w_last[$];
  bit [7:0] r_id[$];
  bit [255:0] r_data[$];
  bit [1:0] r_resp[$];
  bit r_last[$];
  bit [7:0] b_id[$];
  bit [1:0] b_resp[$];

  // One request at a time against memory
  state_e state;
  akg_axi_burst current;
  bit [33:0] lines[$];
  int unsigned line_index;
  bit [511:0] line_data[bit [33:0]];
  bit [1:0] line_resp[bit [33:0]];
  bit [511:0] store_data;
  bit [63:0] store_strb;
  bit [1:0] store_resp;
  bit aw_sent;
  int unsigned w_sent;
  int unsigned init_count;
  int unsigned lasts_waiting;
  int unsigned data_owed;

  // Deliberate faults that the environment must catch
  int unsigned fault = 0;
  int unsigned read_beats = 0;
  int unsigned write_responses = 0;
  initial if (!$value$plusargs("SELFTEST_FAULT=%d", fault)) fault = 0;

  assign s_apb_pready = running_q;
  assign s_apb_prdata = 32'd0;
  assign s_apb_pslverr = 1'b0;
  assign irq = 1'b0;
  assign m_axi_arlen = fault == 4 ? 8'd0 : 8'd1;
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'd0;
  assign m_axi_arprot = 3'd0;
  assign m_axi_arqos = 4'd0;
  assign m_axi_arid = 6'd0;
  assign m_axi_awlen = 8'd1;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'd0;
  assign m_axi_awprot = 3'd0;
  assign m_axi_awqos = 4'd0;
  assign m_axi_awid = 6'd0;
  assign m_axi_awuser = 1'b0;

  // Start a request once its write data is in
  function automatic void start_next();
    akg_axi_burst next;
    akg_bad_e bad;
    bit take_write;
    if (ar_queue.size() == 0 && aw_queue.size() == 0) return;
    take_write = ar_queue.size() == 0 || (aw_queue.size() != 0 && aw_queue[0].serial < ar_queue[0].serial);
    if (take_write) begin
      if (lasts_waiting == 0) return;
      next = aw_queue.pop_front();
      lasts_waiting--;
      data_owed--;
      forever begin
        next.wdata.push_back(w_data.pop_front());
        next.wstrb.push_back(w_strb.pop_front());
        next.wlast.push_back(w_last.pop_front());
        if (next.wlast[next.wlast.size() - 1]) break;
      end
      bad = next.check_addr(PARTS);
      if (bad == BAD_NONE) bad = next.check_wlast();
      if (fault == 3) bad = BAD_NONE;
      if (bad != BAD_NONE) begin
        b_id.push_back(next.id);
        b_resp.push_back(RESP_SLVERR);
        return;
      end
      current = next;
      current.lines(lines);
      line_index = 0;
      store_resp = RESP_OKAY;
      begin_store();
    end else begin
      next = ar_queue.pop_front();
      bad = next.check_addr(PARTS);
      if (bad != BAD_NONE) begin
        for (int unsigned i = 0; i < next.beats(); i++) begin
          r_id.push_back(next.id);
          r_data.push_back('0);
          r_resp.push_back(RESP_SLVERR);
          r_last.push_back(i == next.len);
        end
        return;
      end
      current = next;
      current.lines(lines);
      line_index = 0;
      line_data.delete();
      line_resp.delete();
      m_axi_araddr <= {lines[0], 6'd0};
      m_axi_arvalid_q <= 1'b1;
      state = FETCH_AR;
    end
  endfunction

  // Merge the burst's strobed bytes for the current line and send them
  function automatic void begin_store();
    int unsigned low;
    int unsigned high;
    bit [39:0] a;
    store_data = '0;
    store_strb = '0;
    for (int unsigned i = 0; i < current.beats(); i++) begin
      a = current.beat_addr(i);
      if (a[39:6] != lines[line_index]) continue;
      current.lanes(i, low, high);
      for (int unsigned k = low; k <= high; k++) begin
        if (current.wstrb[i][k]) begin
          store_data[{a[5], 5'(k)}*8+:8] = current.wdata[i][k*8+:8];
          store_strb[{a[5], 5'(k)}] = 1'b1;
        end
      end
    end
    m_axi_awaddr <= {lines[line_index], 6'd0};
    m_axi_awvalid_q <= 1'b1;
    m_axi_wdata <= store_data[255:0];
    m_axi_wstrb <= store_strb[31:0];
    m_axi_wlast <= 1'b0;
    m_axi_wvalid_q <= 1'b1;
    aw_sent = 0;
    w_sent = 0;
    state = STORE;
  endfunction

  function automatic void finish_read();
    bit [39:0] a;
    bit [33:0] line;
    for (int unsigned i = 0; i < current.beats(); i++) begin
      a = current.beat_addr(i);
      line = a[39:6];
      r_id.push_back(current.id);
      r_data.push_back(line_data[line][a[5]*256+:256]);
      r_resp.push_back(line_resp[line]);
      r_last.push_back(i == current.len);
    end
    state = IDLE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_queue.delete();
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      r_id.delete();
      r_data.delete();
      r_resp.delete();
      r_last.delete();
      b_id.delete();
      b_resp.delete();
      state = IDLE;
      init_count = 0;
      lasts_waiting = 0;
      data_owed = 0;
      s_axi_arready_q <= 1'b0;
      s_axi_awready_q <= 1'b0;
      s_axi_wready_q <= 1'b0;
      s_axi_rvalid_q <= 1'b0;
      s_axi_bvalid_q <= 1'b0;
      m_axi_arvalid_q <= 1'b0;
      m_axi_awvalid_q <= 1'b0;
      m_axi_wvalid_q <= 1'b0;
      m_axi_rready_q <= 1'b1;
      m_axi_bready_q <= 1'b1;
    end else begin
      if (init_count < INIT_CYCLES) init_count++;

      // Subordinate handshakes
      if (s_axi_arvalid && s_axi_arready) begin
        akg_axi_burst b;
        b = new();
        b.id = s_axi_arid;
        b.addr = s_axi_araddr;
        b.len = s_axi_arlen;
        b.size = s_axi_arsize;
        b.burst = s_axi_arburst;
        b.user = {3'd0, s_axi_aruser};
        ar_queue.push_back(b);
      end
      if (s_axi_awvalid && s_axi_awready) begin
        akg_axi_burst b;
        b = new();
        b.write = 1;
        b.id = s_axi_awid;
        b.addr = s_axi_awaddr;
        b.len = s_axi_awlen;
        b.size = s_axi_awsize;
        b.burst = s_axi_awburst;
        b.user = s_axi_awuser;
        aw_queue.push_back(b);
        data_owed++;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        if (s_axi_wlast) lasts_waiting++;
        w_data.push_back(s_axi_wdata);
        w_strb.push_back(s_axi_wstrb);
        w_last.push_back(s_axi_wlast);
      end
      if (s_axi_rvalid && s_axi_rready) begin
        read_beats++;
        void'(r_id.pop_front());
        void'(r_data.pop_front());
        void'(r_resp.pop_front());
        void'(r_last.pop_front());
      end
      if (s_axi_bvalid && s_axi_bready) begin
        void'(b_id.pop_front());
        void'(b_resp.pop_front());
      end

      // Manager side
      case (state)
        IDLE: start_next();
        FETCH_AR: begin
          if (m_axi_arready) begin
            m_axi_arvalid_q <= 1'b0;
            state = FETCH_R;
          end
        end
        FETCH_R: begin
          if (m_axi_rvalid && m_axi_rready) begin
            if (!line_data.exists(lines[line_index])) begin
              line_data[lines[line_index]] = '0;
              line_resp[lines[line_index]] = RESP_OKAY;
            end
            line_data[lines[line_index]][m_axi_rlast*256+:256] = m_axi_rdata;
            if (m_axi_rresp != RESP_OKAY) line_resp[lines[line_index]] = m_axi_rresp;
            if (m_axi_rlast) begin
              line_index++;
              if (line_index == lines.size()) finish_read();
              else begin
                m_axi_araddr <= {lines[line_index], 6'd0};
                m_axi_arvalid_q <= 1'b1;
                state = FETCH_AR;
              end
            end
          end
        end
        STORE: begin
          if (m_axi_awvalid && m_axi_awready) begin
            aw_sent = 1;
            m_axi_awvalid_q <= 1'b0;
          end
          if (m_axi_wvalid && m_axi_wready) begin
            w_sent++;
            if (w_sent == 1) begin
              m_axi_wdata <= store_data[511:256];
              m_axi_wstrb <= store_strb[63:32];
              m_axi_wlast <= 1'b1;
            end else m_axi_wvalid_q <= 1'b0;
          end
          if (aw_sent && w_sent == 2) state = STORE_B;
        end
        STORE_B: begin
          if (m_axi_bvalid && m_axi_bready) begin
            if (m_axi_bresp != RESP_OKAY) store_resp = m_axi_bresp;
            line_index++;
            if (line_index == lines.size()) begin
              write_responses++;
              if (!(fault == 2 && write_responses == 10)) begin
                b_id.push_back(current.id);
                b_resp.push_back(store_resp);
              end
              state = IDLE;
            end else begin_store();
          end
        end
        default: state = IDLE;
      endcase

      // Drive the next cycle
      s_axi_arready_q <= init_count >= INIT_CYCLES && ar_queue.size() < 64;
      s_axi_awready_q <= init_count >= INIT_CYCLES && aw_queue.size() < 32;
      s_axi_wready_q <= init_count >= INIT_CYCLES && data_owed > lasts_waiting && w_data.size() < 512;
      m_axi_rready_q <= 1'b1;
      m_axi_bready_q <= 1'b1;
      s_axi_rvalid_q <= r_id.size() != 0;
      if (r_id.size() != 0) begin
        s_axi_rid <= r_id[0];
        s_axi_rdata <= fault == 1 && read_beats == 40 ? r_data[0] ^ 256'h100 : r_data[0];
        s_axi_rresp <= r_resp[0];
        s_axi_rlast <= r_last[0];
      end
      s_axi_bvalid_q <= b_id.size() != 0;
      if (b_id.size() != 0) begin
        s_axi_bid <= b_id[0];
        s_axi_bresp <= b_resp[0];
      end
    end
  end
endmodule
