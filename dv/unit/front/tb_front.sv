// Front unit testbench
`timescale 1ns / 1ps
`include "akg_defs.vh"

module tb_front;

  localparam int PARTS = 4;
  localparam int MAX_CYCLES = 400000;

  // Clock, reset and the design
  bit clk;
  bit rst_n;
  bit init_done;
  longint cyc;

  always #1 clk = !clk;

  logic [7:0] awid, arid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst;
  logic [4:0] awuser;
  logic [1:0] aruser;
  logic awvalid, arvalid, wvalid, wlast, rready, bready;
  logic awready, arready, wready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic [7:0] bid, rid;
  logic [1:0] bresp, rresp;
  logic bvalid, rvalid, rlast;
  logic [255:0] rdata;

  logic fe_op_valid, fe_op_write, fe_op_stash;
  logic [ 3:0] fe_op_qid;
  logic [33:0] fe_op_line;
  logic [1:0] fe_op_part, fe_op_alloc_part, fe_op_half, fe_op_half_full;
  logic [ 5:0] fe_op_slot;
  logic [15:0] fe_kill;
  logic tp_op_ready, tp_cmt_valid, tp_cmt_replay, tp_cmt_park, tp_unpark;
  logic [3:0] tp_cmt_qid;
  logic dt_ret_valid, dt_ret_write;
  logic [5:0] dt_ret_slot;
  logic [3:0] dt_ret_resp;
  logic [511:0] dt_ret_data;
  logic dt_wdb_rd_valid;
  logic [5:0] dt_wdb_rd_slot;
  logic [511:0] fe_wdb_rd_data;
  logic [63:0] fe_wdb_rd_strb;
  logic [1:0] fe_wdb_rd_ue;
  logic fe_err_valid;
  logic [3:0] fe_err_code;
  logic [39:0] fe_err_addr;
  logic fe_rdb_err_valid;
  logic [3:0] fe_rdb_err_code;
  logic [39:0] fe_rdb_err_addr;
  logic fe_wdb_err_valid;
  logic [3:0] fe_wdb_err_code;
  logic [39:0] fe_wdb_err_addr;

  akg_front #(
      .PARTS(PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awuser(awuser),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock(1'b1),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_aruser(aruser),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .fe_op_valid(fe_op_valid),
      .fe_op_qid(fe_op_qid),
      .fe_op_write(fe_op_write),
      .fe_op_line(fe_op_line),
      .fe_op_part(fe_op_part),
      .fe_op_alloc_part(fe_op_alloc_part),
      .fe_op_stash(fe_op_stash),
      .fe_op_slot(fe_op_slot),
      .fe_op_half(fe_op_half),
      .fe_op_half_full(fe_op_half_full),
      .fe_kill(fe_kill),
      .tp_op_ready(tp_op_ready),
      .tp_cmt_valid(tp_cmt_valid),
      .tp_cmt_qid(tp_cmt_qid),
      .tp_cmt_replay(tp_cmt_replay),
      .tp_cmt_park(tp_cmt_park),
      .tp_unpark(tp_unpark),
      .init_done(init_done),
      .dt_ret_valid(dt_ret_valid),
      .dt_ret_write(dt_ret_write),
      .dt_ret_slot(dt_ret_slot),
      .dt_ret_resp(dt_ret_resp),
      .dt_ret_data(dt_ret_data),
      .dt_wdb_rd_valid(dt_wdb_rd_valid),
      .dt_wdb_rd_slot(dt_wdb_rd_slot),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .fe_err_valid(fe_err_valid),
      .fe_err_code(fe_err_code),
      .fe_err_addr(fe_err_addr),
      .fe_rdb_err_valid(fe_rdb_err_valid),
      .fe_rdb_err_code(fe_rdb_err_code),
      .fe_rdb_err_addr(fe_rdb_err_addr),
      .fe_wdb_err_valid(fe_wdb_err_valid),
      .fe_wdb_err_code(fe_wdb_err_code),
      .fe_wdb_err_addr(fe_wdb_err_addr)
  );

  // Results
  int n_pass;
  int n_fail;

  function automatic void check(bit ok, string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      $error("cycle %0d: %s", cyc, what);
    end
  endfunction

  // Knobs, changed per phase
  int p_op_ready = 90;
  int p_replay = 4;
  int p_park = 2;
  int ret_delay_max = 6;
  int p_rready = 80;
  int p_bready = 80;
  int p_resp_err = 5;
  int p_valid_gap = 20;
  int p_flip = 0;

  // Memory model
  byte ref_mem[bit [39:0]];
  byte arr_mem[bit [39:0]];

  function automatic byte pattern(bit [39:0] a);
    return a[7:0] ^ {a[13:8], 2'b01} ^ (a[21:14] * 8'd7);
  endfunction

  function automatic byte ref_rd(bit [39:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : pattern(a);
  endfunction

  function automatic byte arr_rd(bit [39:0] a);
    return arr_mem.exists(a) ? arr_mem[a] : pattern(a);
  endfunction

  // Bursts and their line ops, as the model splits them
  class Op;
    bit write;
    bit [33:0] line;
    bit [1:0] half;
    bit [63:0] strb;
    bit [511:0] data;
    bit [3:0] resp;
    bit [1:0] ue;
    bit done;
  endclass

  class Burst;
    bit write;
    bit [7:0] id;
    bit [39:0] addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] kind;
    bit [4:0] user;
    int wlast_at;
    bit bad;
    bit [255:0] wd[$];
    bit [31:0] ws[$];
    bit [39:0] baddr[$];
    int bop[$];
    Op ops[$];
    bit [255:0] exp[$];
    int seen;
  endclass

  function automatic bit [39:0] beat_addr(Burst b, int k);
    automatic int bytes = 1 << b.size;
    automatic bit [39:0] aligned = b.addr & ~(bytes - 1);
    bit [39:0] region, base;
    case (b.kind)
      `AKG_BURST_FIXED: return b.addr;
      `AKG_BURST_WRAP: begin
        region = bytes * (b.len + 1);
        base   = b.addr & ~(region - 1);
        return base + ((b.addr - base + k * bytes) % region);
      end
      default: return (k == 0) ? b.addr : aligned + k * bytes;
    endcase
  endfunction

  function automatic bit is_bad(Burst b);
    automatic int bytes = 1 << b.size;
    bit [39:0] last_byte;
    automatic bit [1:0] part = b.user[1:0];
    if (b.size > 5) return 1;
    if (b.kind == 2'b11) return 1;
    if (part >= PARTS) return 1;
    if (b.write && b.user[2] && b.user[4:3] >= PARTS) return 1;
    if (b.write && b.wlast_at != b.len) return 1;
    if (b.kind == `AKG_BURST_INCR) begin
      last_byte = (b.addr & ~(bytes - 1)) + (b.len + 1) * bytes - 1;
      if (last_byte[39:12] != b.addr[39:12]) return 1;
    end
    if (b.kind == `AKG_BURST_WRAP) begin
      if (!(b.len inside {1, 3, 7, 15})) return 1;
      if ((b.addr & (bytes - 1)) != 0) return 1;
    end
    if (b.kind == `AKG_BURST_FIXED && b.len > 15) return 1;
    return 0;
  endfunction

  // Split into runs of beats on one line
  function automatic void split(Burst b);
    automatic int bytes = 1 << b.size;
    Op op;
    b.bad = is_bad(b);
    b.ops.delete();
    b.baddr.delete();
    b.bop.delete();
    if (b.bad) begin
      if (!b.write) begin
        op = new;
        op.line = b.addr[39:6];
        b.ops.push_back(op);
      end
      return;
    end
    for (int k = 0; k <= b.len; k++) begin
      automatic bit [39:0] a = beat_addr(b, k);
      automatic int lo = a[4:0];
      automatic int hi = (a[4:0] & ~(bytes - 1)) + bytes - 1;
      if (b.ops.size() == 0 || b.ops[$].line != a[39:6]) begin
        op = new;
        op.write = b.write;
        op.line = a[39:6];
        b.ops.push_back(op);
      end
      op = b.ops[$];
      b.baddr.push_back(a);
      b.bop.push_back(b.ops.size() - 1);
      if (!b.write) op.half[a[5]] = 1;
      else begin
        for (int i = lo; i <= hi; i++) begin
          if (b.ws[k][i]) begin
            op.strb[a[5]*32+i] = 1;
            op.data[(a[5]*32+i)*8+:8] = b.wd[k][i*8+:8];
          end
        end
      end
    end
    if (b.write) begin
      foreach (b.ops[i]) b.ops[i].half = {|b.ops[i].strb[63:32], |b.ops[i].strb[31:0]};
    end
  endfunction

  // Traffic queues and expectations
  Burst ar_q[$];
  Burst aw_q[$];
  Burst w_q[$];
  Burst r_exp[int][$];
  Burst b_exp[int][$];
  Op rd_ops[$];
  Op wr_ops[$];
  Burst rd_bursts_of_op[$];
  bit [39:0] err_exp[$];
  int rd_busy[bit [33:0]];
  int wr_busy[bit [33:0]];
  int outstanding;
  int r_beats;
  longint r_first_cycle, r_last_cycle;
  longint ar_hs_cycle;
  longint first_r_cycle;
  int aw_hs_count, wlast_hs_count;

  function automatic void lines_of(Burst b, ref bit [33:0] ls[$]);
    ls.delete();
    foreach (b.ops[i]) ls.push_back(b.ops[i].line);
  endfunction

  function automatic bit lines_free(Burst b);
    bit [33:0] ls[$];
    if (b.bad) return 1;
    lines_of(b, ls);
    foreach (ls[i]) begin
      if (wr_busy.exists(ls[i]) && wr_busy[ls[i]] > 0) return 0;
      if (b.write && rd_busy.exists(ls[i]) && rd_busy[ls[i]] > 0) return 0;
    end
    return 1;
  endfunction

  function automatic void mark(Burst b, int delta);
    bit [33:0] ls[$];
    if (b.bad) return;
    lines_of(b, ls);
    foreach (ls[i]) begin
      if (b.write) wr_busy[ls[i]] = wr_busy.exists(ls[i]) ? wr_busy[ls[i]] + delta : delta;
      else rd_busy[ls[i]] = rd_busy.exists(ls[i]) ? rd_busy[ls[i]] + delta : delta;
    end
  endfunction

  // Build a random burst, legal or of one malformed kind
  function automatic Burst make_burst(bit write, int malformed, bit [7:0] id);
    automatic Burst b = new;
    int bytes;
    int max_beats;
    b.write = write;
    b.id = id;
    b.size = $urandom_range(0, 5);
    b.kind = ($urandom_range(0, 9) < 6) ?
        `AKG_BURST_INCR : (($urandom_range(0, 1) == 1) ? `AKG_BURST_WRAP : `AKG_BURST_FIXED);
    bytes = 1 << b.size;
    b.user = {2'b00, 1'b0, 2'(($urandom_range(0, 99) < 70) ? 0 : $urandom_range(0, PARTS - 1))};
    if (write && $urandom_range(0, 9) == 0)
      b.user = {2'($urandom_range(0, PARTS - 1)), 1'b1, 2'($urandom_range(0, PARTS - 1))};
    case (b.kind)
      `AKG_BURST_WRAP:  b.len = (2 << $urandom_range(0, 3)) - 1;
      `AKG_BURST_FIXED: b.len = $urandom_range(0, 15);
      default: begin
        max_beats = ($urandom_range(0, 9) == 0) ? 4096 / bytes : 512 / bytes;
        if (max_beats > 256) max_beats = 256;
        b.len = $urandom_range(0, max_beats - 1);
        if ($urandom_range(0, 3) == 0) b.len = $urandom_range(0, 3);
      end
    endcase
    // Keep legal INCR bursts inside the 4 KB page
    b.addr = {24'h0000_01, 4'($urandom_range(0, 15)), 12'($urandom)};
    if (b.kind == `AKG_BURST_WRAP || $urandom_range(0, 2) != 0) b.addr &= ~(bytes - 1);
    if (b.kind == `AKG_BURST_INCR) begin
      automatic int span = (b.len + 1) * bytes;
      if ((b.addr[11:0] & ~(bytes - 1)) + span > 4096)
        b.addr[11:0] = 12'(4096 - span) & ~(bytes - 1);
    end
    b.wlast_at = b.len;
    case (malformed)
      1: begin
        b.kind = `AKG_BURST_INCR;
        b.addr[11:0] = 12'hfc0 | 12'($urandom_range(0, 63));
        b.size = 5;
        b.len = $urandom_range(2, 20);
      end
      2: begin
        b.kind = `AKG_BURST_WRAP;
        b.len  = $urandom_range(0, 1) ? 0 : ($urandom_range(0, 1) ? 2 : 5);
      end
      3: begin
        b.kind = `AKG_BURST_WRAP;
        b.size = $urandom_range(1, 5);
        b.len = 3;
        b.addr[4:0] = 5'(1 << $urandom_range(0, b.size - 1));
      end
      4: b.kind = 2'b11;
      5: begin
        b.size = $urandom_range(6, 7);
        b.len  = $urandom_range(0, 3);
      end
      6: begin
        b.kind = `AKG_BURST_FIXED;
        b.len  = $urandom_range(16, 40);
      end
      7: b.user[1:0] = 2'(PARTS + $urandom_range(0, 3 - PARTS));
      8: b.user = {2'(PARTS + $urandom_range(0, 3 - PARTS)), 1'b1, 2'd0};
      9: b.wlast_at = b.len + $urandom_range(1, 3);
      10: begin
        if (b.len == 0) b.len = $urandom_range(1, 3);
        if (b.kind == `AKG_BURST_WRAP) b.kind = `AKG_BURST_INCR;
        b.wlast_at = $urandom_range(0, b.len - 1);
      end
      default: ;
    endcase
    if (write) begin
      automatic int nbeats = b.wlast_at + 1;
      for (int k = 0; k < nbeats; k++) begin
        bit [255:0] d;
        bit [ 31:0] s;
        for (int i = 0; i < 8; i++) d[i*32+:32] = $urandom;
        s = ($urandom_range(0, 3) == 0) ? $urandom : 32'hffff_ffff;
        b.wd.push_back(d);
        b.ws.push_back(s);
      end
    end
    split(b);
    return b;
  endfunction

  // Queue a burst once its lines are free of conflicting traffic
  task automatic send(Burst b);
    while (!lines_free(b) && !stop_gen) @(posedge clk);
    if (stop_gen) return;
    mark(b, 1);
    outstanding++;
    if (b.bad) err_exp.push_back(b.addr);
    if (b.write) begin
      aw_q.push_back(b);
      w_q.push_back(b);
    end else ar_q.push_back(b);
  endtask

  // AR, AW and W drivers
  int w_beat;
  bit stop_gen;
  int n_replay, n_park, n_killed, n_r_stall, n_same_id;

  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 0;
      awvalid <= 0;
      wvalid  <= 0;
      w_beat = 0;
    end else begin
      // AR
      if (arvalid && arready) begin
        automatic Burst b = ar_q.pop_front();
        ar_hs_cycle = cyc;
        if (!b.bad) begin
          foreach (b.baddr[k]) begin
            bit [255:0] e;
            automatic bit [39:0] h = {b.baddr[k][39:5], 5'd0};
            for (int i = 0; i < 32; i++) e[i*8+:8] = ref_rd(h + i);
            b.exp.push_back(e);
          end
        end
        foreach (b.ops[i]) begin
          rd_ops.push_back(b.ops[i]);
          rd_bursts_of_op.push_back(b);
        end
        if (r_exp.exists(b.id) && r_exp[b.id].size() > 0) n_same_id++;
        r_exp[b.id].push_back(b);
        arvalid <= 0;
      end
      if ((!arvalid || arready) && ar_q.size() > 0 && !(arvalid && arready && ar_q.size() == 0)
          && $urandom_range(
              0, 99
          ) >= p_valid_gap) begin
        automatic Burst b = ar_q[0];
        arvalid <= 1;
        arid <= b.id;
        araddr <= b.addr;
        arlen <= b.len;
        arsize <= b.size;
        arburst <= b.kind;
        aruser <= b.user[1:0];
      end

      // AW
      if (awvalid && awready) begin
        automatic Burst b = aw_q.pop_front();
        aw_hs_count++;
        foreach (b.ops[i]) wr_ops.push_back(b.ops[i]);
        b_exp[b.id].push_back(b);
        awvalid <= 0;
      end
      if ((!awvalid || awready) && aw_q.size() > 0 && $urandom_range(0, 99) >= p_valid_gap) begin
        automatic Burst b = aw_q[0];
        awvalid <= 1;
        awid <= b.id;
        awaddr <= b.addr;
        awlen <= b.len;
        awsize <= b.size;
        awburst <= b.kind;
        awuser <= b.user;
      end

      // W
      if (wvalid && wready) begin
        check(aw_hs_count > wlast_hs_count, "W beat accepted before its AW");
        if (wlast) begin
          wlast_hs_count++;
          void'(w_q.pop_front());
          w_beat = 0;
        end else w_beat++;
        wvalid <= 0;
      end
      if ((!wvalid || wready) && w_q.size() > 0 && $urandom_range(0, 99) >= p_valid_gap) begin
        automatic Burst b = w_q[0];
        wvalid <= 1;
        wdata  <= b.wd[w_beat];
        wstrb  <= b.ws[w_beat];
        wlast  <= (w_beat == b.wlast_at);
      end
    end
  end

  // R and B monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      rready <= 0;
      bready <= 0;
    end else begin
      if (rvalid && rready) begin
        if (first_r_cycle < 0) first_r_cycle = cyc;
        if (r_first_cycle < 0) r_first_cycle = cyc;
        r_last_cycle = cyc;
        r_beats++;
        if (!r_exp.exists(rid) || r_exp[rid].size() == 0)
          check(0, $sformatf("R beat for idle ID %0d", rid));
        else begin
          automatic Burst b = r_exp[rid][0];
          automatic int k = b.seen;
          bit [1:0] er;
          bit [255:0] ed;
          if (b.bad) begin
            er = `AKG_RESP_SLVERR;
            ed = '0;
          end else begin
            automatic Op op = b.ops[b.bop[k]];
            er = b.baddr[k][5] ? op.resp[3:2] : op.resp[1:0];
            ed = b.exp[k];
            check(op.done, "R beat before its line op committed");
          end
          check(rlast == (k == b.len), $sformatf("RLAST on beat %0d of %0d, ID %0d", k, b.len, rid
                ));
          check(rresp == er, $sformatf("RRESP %0d, expected %0d, ID %0d beat %0d", rresp, er, rid, k
                ));
          if (b.bad || !b.ops[b.bop[k]].ue[b.baddr[k][5]])
            check(rdata == ed, $sformatf(
                  "RDATA of ID %0d beat %0d addr %h", rid, k, b.bad ? b.addr : b.baddr[k]));
          b.seen++;
          if (k == b.len) begin
            void'(r_exp[rid].pop_front());
            mark(b, -1);
            outstanding--;
          end
        end
      end

      if (bvalid && bready) begin
        if (!b_exp.exists(bid) || b_exp[bid].size() == 0)
          check(0, $sformatf("B for idle ID %0d", bid));
        else begin
          automatic Burst b = b_exp[bid].pop_front();
          automatic bit [1:0] er = b.bad ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
          if (!b.bad) begin
            foreach (b.ops[i]) begin
              check(b.ops[i].done, "B before its line ops completed");
              if (b.ops[i].resp[1:0] > er) er = b.ops[i].resp[1:0];
            end
            for (int k = 0; k <= b.len; k++) begin
              automatic bit [39:0] a = b.baddr[k];
              automatic int bytes = 1 << b.size;
              automatic int lo = a[4:0];
              automatic int hi = (a[4:0] & ~(bytes - 1)) + bytes - 1;
              for (int i = lo; i <= hi; i++)
              if (b.ws[k][i]) ref_mem[{a[39:5], 5'd0}+i] = b.wd[k][i*8+:8];
            end
          end
          check(bresp == er, $sformatf("BRESP %0d, expected %0d, ID %0d", bresp, er, bid));
          mark(b, -1);
          outstanding--;
        end
      end

      if (rvalid && !rready) n_r_stall++;
      rready <= ($urandom_range(0, 99) < p_rready);
      bready <= ($urandom_range(0, 99) < p_bready);
    end
  end

  // Error events
  always @(posedge clk) begin
    if (rst_n && fe_err_valid) begin
      automatic int idx[$] = err_exp.find_first_index(x) with (x == fe_err_addr);
      check(fe_err_code == `AKG_ERR_MALFORMED, "error class");
      if (idx.size() == 0) check(0, $sformatf("unexpected error event at %h", fe_err_addr));
      else begin
        err_exp.delete(idx[0]);
        check(1, "");
      end
    end
  end

  // Tag pipe stub
  typedef struct {
    bit valid;
    bit [3:0] qid;
    bit write;
    bit [33:0] line;
    bit [1:0] part, alloc, half, half_full;
    bit stash;
    bit [5:0] slot;
    bit killed;
  } stage_t;

  stage_t st[1:4];
  int unpark_wait;
  bit tb_parked;
  bit expect_reoffer;
  bit [3:0] reoffer_qid;

  typedef struct {
    bit write;
    bit [5:0] slot;
    bit [3:0] resp;
    bit [511:0] data;
    longint at;
    Op op;
    bit [1:0] ue;
  } ret_t;

  ret_t ret_q[$];
  ret_t wdb_q[$];
  ret_t wdb_pipe[$];

  // Buffer RAM errors: expected events as {code, address}, and the read op of each slot
  bit [43:0] buf_err_exp[$];
  Op rdb_op[64];
  bit rdb_flipped[64];
  int n_flip_rdb;
  int n_flip_wdb;

  // Flip one or two bits of one word in a write data buffer row about to be read
  task automatic flip_wdb(input bit [5:0] slot, output bit [1:0] ue);
    int word;
    int bits;
    int first;
    ue = 2'b00;
    if ($urandom_range(0, 99) >= p_flip) return;
    word = $urandom_range(0, 8);
    bits = $urandom_range(1, 2);
    first = $urandom_range(0, 71);
    dut.u_write.u_wdb.flip_bit(slot, 72 * word + first);
    if (bits == 2) dut.u_write.u_wdb.flip_bit(slot, 72 * word + (first + $urandom_range(1, 71)) % 72);
    buf_err_exp.push_back({(bits == 2) ? 4'd12 : 4'd15, 28'd0, 4'd2, 2'b00, slot});
    n_flip_wdb++;
    if (bits == 2) ue = (word == 8) ? 2'b11 : ((word < 4) ? 2'b01 : 2'b10);
  endtask

  // Flip bits in a read data buffer row that holds returned data and waits for its read
  always @(negedge clk) begin
    if (rst_n && p_flip > 0 && $urandom_range(0, 99) < p_flip) begin
      automatic int slot = $urandom_range(0, 63);
      automatic int word = $urandom_range(0, 7);
      automatic int half = word / 4;
      automatic int bits = $urandom_range(1, 2);
      automatic int first = $urandom_range(0, 71);
      if (dut.u_rdata.valid_reg[slot] && dut.u_rdata.ready_reg[slot] && !dut.u_rdata.err_reg[slot] &&
          rdb_op[slot] != null && rdb_op[slot].resp[2*half+:2] == `AKG_RESP_OKAY &&
          rdb_op[slot].ue == 2'b00 && !rdb_flipped[slot]) begin
        dut.u_rdata.u_rdb.flip_bit(slot, 72 * word + first);
        if (bits == 2) begin
          dut.u_rdata.u_rdb.flip_bit(slot, 72 * word + (first + $urandom_range(1, 71)) % 72);
          rdb_op[slot].resp[2*half+:2] = `AKG_RESP_SLVERR;
          rdb_op[slot].ue[half] = 1'b1;
        end
        rdb_flipped[slot] = 1'b1;
        buf_err_exp.push_back({(bits == 2) ? 4'd11 : 4'd15, 28'd0, 4'd1, 2'b00, 6'(slot)});
        n_flip_rdb++;
      end
    end
  end

  // Match buffer error events
  always @(posedge clk) begin
    if (rst_n) begin
      if (fe_rdb_err_valid) match_buf_err({fe_rdb_err_code, fe_rdb_err_addr});
      if (fe_wdb_err_valid) match_buf_err({fe_wdb_err_code, fe_wdb_err_addr});
    end
  end

  function automatic void match_buf_err(bit [43:0] event_value);
    automatic int idx[$] = buf_err_exp.find_first_index(x) with (x == event_value);
    if (idx.size() == 0) check(0, $sformatf("unexpected buffer error event %h", event_value));
    else begin
      buf_err_exp.delete(idx[0]);
      check(1, "");
    end
  endfunction

  function automatic bit [3:0] rand_resp(bit write);
    automatic bit [3:0] r = 0;
    if ($urandom_range(0, 99) < p_resp_err) r[1:0] = $urandom_range(2, 3);
    if (!write && $urandom_range(0, 99) < p_resp_err) r[3:2] = $urandom_range(2, 3);
    return r;
  endfunction

  function automatic int ret_delay();
    return (ret_delay_max == 0) ?
        0 : (($urandom_range(0, 3) == 0) ? $urandom_range(0, ret_delay_max) : 0);
  endfunction

  // Lines whose read burst has issued its first op and will read the line again in its last op
  bit revisit_open[bit [33:0]];

  // Check and execute a committed op
  function automatic void commit_op(stage_t s);
    Op op;
    Burst b;
    if (!s.write) begin
      if (rd_ops.size() == 0) begin
        check(0, "read op not expected");
        return;
      end
      op = rd_ops.pop_front();
      b  = rd_bursts_of_op.pop_front();
      check(s.line == op.line, $sformatf("read op line %h, expected %h", s.line, op.line));
      check(s.killed == b.bad, $sformatf("read op kill %0d, malformed %0d", s.killed, b.bad));
      if (!b.bad && b.ops.size() > 1 && b.ops[0].line == b.ops[$].line) begin
        if (op == b.ops[0]) revisit_open[op.line] = 1;
        else if (op == b.ops[$]) revisit_open.delete(op.line);
      end
      if (!b.bad) begin
        ret_t r;
        check(s.half == op.half, $sformatf("read op half %b, expected %b", s.half, op.half));
        check(s.part == b.user[1:0] && s.alloc == b.user[1:0] && !s.stash, "read op partition");
        r.write = 0;
        r.slot  = s.slot;
        r.resp  = rand_resp(0);
        for (int i = 0; i < 64; i++) r.data[i*8+:8] = arr_rd({s.line, 6'd0} + i);
        r.at = cyc + 3 + ret_delay();
        op.resp = r.resp;
        op.done = 1;
        ret_q.push_back(r);
        rdb_op[s.slot] = op;
        rdb_flipped[s.slot] = 1'b0;
      end
    end else begin
      ret_t w;
      check(!s.killed, "write op killed");
      if (wr_ops.size() == 0) begin
        check(0, "write op not expected");
        return;
      end
      op = wr_ops.pop_front();
      check(s.line == op.line, $sformatf("write op line %h, expected %h", s.line, op.line));
      check(!revisit_open.exists(s.line), $sformatf(
            "write op to line %h between the two read ops of one burst on that line", s.line));
      check(s.half == op.half, $sformatf("write op half %b, expected %b", s.half, op.half));
      check(s.half_full == {&op.strb[63:32], &op.strb[31:0]}, "write op half_full");
      w.write = 1;
      w.slot = s.slot;
      w.op = op;
      w.at = cyc + ret_delay();
      wdb_q.push_back(w);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i <= 4; i++) st[i].valid = 0;
      tp_op_ready <= 0;
      tp_cmt_valid <= 0;
      tp_cmt_replay <= 0;
      tp_cmt_park <= 0;
      tp_unpark <= 0;
      dt_ret_valid <= 0;
      dt_wdb_rd_valid <= 0;
      unpark_wait = 0;
      tb_parked = 0;
      expect_reoffer = 0;
      ret_q.delete();
      wdb_q.delete();
      wdb_pipe.delete();
    end else begin
      automatic bit replay = tp_cmt_valid && tp_cmt_replay;
      stage_t t0;

      // Offer again right after a replay, and never while parked
      if (expect_reoffer)
        check(fe_op_valid && fe_op_qid == reoffer_qid, "replayed op offered again at once");
      if (tb_parked) check(!fe_op_valid, "op offered while parked");
      expect_reoffer = 0;
      if (tp_cmt_valid && tp_cmt_replay) begin
        reoffer_qid = tp_cmt_qid;
        if (tp_cmt_park && !tp_unpark) tb_parked = 1;
        else expect_reoffer = 1;
      end else if (tp_unpark && tb_parked) begin
        tb_parked = 0;
        expect_reoffer = 1;
      end

      // Report seen in this cycle
      if (tp_cmt_valid) begin
        check(st[4].valid && tp_cmt_qid == st[4].qid, "commit report for the op at T4");
        if (!tp_cmt_replay) commit_op(st[4]);
        n_replay += tp_cmt_replay;
        n_park += tp_cmt_replay && tp_cmt_park;
        n_killed += !tp_cmt_replay && st[4].killed;
      end

      // Advance the pipe
      t0.valid = fe_op_valid && tp_op_ready;
      t0.qid = fe_op_qid;
      t0.write = fe_op_write;
      t0.line = fe_op_line;
      t0.part = fe_op_part;
      t0.alloc = fe_op_alloc_part;
      t0.stash = fe_op_stash;
      t0.slot = fe_op_slot;
      t0.half = fe_op_half;
      t0.half_full = fe_op_half_full;
      t0.killed = 0;
      st[4] = st[3];
      st[4].killed = fe_kill[st[3].qid];
      st[3] = st[2];
      st[2] = st[1];
      st[1] = t0;
      if (replay) for (int i = 1; i <= 4; i++) st[i].valid = 0;

      // Decide the next report
      tp_cmt_valid <= st[4].valid;
      tp_cmt_qid   <= st[4].qid;
      if (st[4].valid && $urandom_range(0, 99) < p_replay) begin
        tp_cmt_replay <= 1;
        if ($urandom_range(0, 99) < p_park * 10) begin
          tp_cmt_park <= 1;
          unpark_wait = $urandom_range(0, 12);
        end else tp_cmt_park <= 0;
      end else begin
        tp_cmt_replay <= 0;
        tp_cmt_park   <= 0;
      end
      tp_unpark <= (unpark_wait == 1) || ($urandom_range(0, 199) == 0);
      if (unpark_wait > 0) unpark_wait--;
      tp_op_ready <= ($urandom_range(0, 99) < p_op_ready);

      // WDB reads: data is back two cycles after the request
      while (wdb_pipe.size() > 0 && wdb_pipe[0].at == cyc) begin
        automatic ret_t w = wdb_pipe.pop_front();
        ret_t c;
        check(fe_wdb_rd_ue == w.ue, $sformatf("WDB halves marked uncorrectable %b, expected %b",
                                              fe_wdb_rd_ue, w.ue));
        for (int i = 0; i < 64; i++) begin
          if (w.ue != 2'b00) begin
            // Take the model's bytes, as the data unit would not apply this write
            if (w.op.strb[i]) arr_mem[{w.op.line, 6'd0}+i] = w.op.data[i*8+:8];
            continue;
          end
          if (w.op.strb[i]) begin
            check(fe_wdb_rd_strb[i] && fe_wdb_rd_data[i*8+:8] == w.op.data[i*8+:8], $sformatf(
                  "WDB byte %0d of line %h", i, w.op.line));
          end else check(!fe_wdb_rd_strb[i], $sformatf("WDB strobe %0d of line %h", i, w.op.line));
          if (fe_wdb_rd_strb[i]) arr_mem[{w.op.line, 6'd0}+i] = fe_wdb_rd_data[i*8+:8];
        end
        c.write = 1;
        c.slot = w.slot;
        c.resp = rand_resp(1);
        c.at = cyc + 1 + ret_delay();
        w.op.resp = c.resp;
        w.op.done = 1;
        ret_q.push_back(c);
      end
      dt_wdb_rd_valid <= 0;
      if (wdb_q.size() > 0 && wdb_q[0].at <= cyc + 1) begin
        automatic ret_t w = wdb_q.pop_front();
        dt_wdb_rd_valid <= 1;
        dt_wdb_rd_slot  <= w.slot;
        w.at = cyc + 3;
        flip_wdb(w.slot, w.ue);
        wdb_pipe.push_back(w);
      end

      // Return port: one item per cycle, any ready item
      dt_ret_valid <= 0;
      begin
        automatic int ready[$];
        foreach (ret_q[i]) if (ret_q[i].at <= cyc + 1) ready.push_back(i);
        if (ready.size() > 0) begin
          automatic
          int
          pick = (ret_delay_max == 0) ? ready[0] : ready[$urandom_range(
              0, ready.size()-1
          )];
          automatic ret_t r = ret_q[pick];
          ret_q.delete(pick);
          dt_ret_valid <= 1;
          dt_ret_write <= r.write;
          dt_ret_slot  <= r.slot;
          dt_ret_resp  <= r.resp;
          dt_ret_data  <= r.data;
        end
      end
    end
  end

  // Watchdog and cycle count
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cyc);
  end

  // Phases
  task automatic drain(string what);
    automatic longint start = cyc;
    while (outstanding > 0 || ar_q.size() > 0 || aw_q.size() > 0 || w_q.size() > 0) begin
      @(posedge clk);
      if (cyc - start > 60000) begin
        $fatal(1, "%s: no progress, %0d bursts outstanding", what, outstanding);
      end
    end
    repeat (20) @(posedge clk);
    check(err_exp.size() == 0, $sformatf("%s: %0d error events missing", what, err_exp.size()));
    check(buf_err_exp.size() == 0, $sformatf("%s: %0d buffer error events missing", what,
                                             buf_err_exp.size()));
    check(rd_ops.size() == 0 && wr_ops.size() == 0, $sformatf("%s: line ops never issued", what));
    $display("[%0d] %s done: %0d passed, %0d failed so far", cyc, what, n_pass, n_fail);
    $display("  replays %0d, parks %0d, killed ops %0d, R stalls %0d, reads behind same ID %0d",
             n_replay, n_park, n_killed, n_r_stall, n_same_id);
  endtask

  task automatic do_reset();
    rst_n = 0;
    init_done = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);
    check(!arready && !awready && !wready && !rvalid && !bvalid && !fe_op_valid,
          "ready or valid before init_done");
    check(fe_kill == '0, "kill flags set with no line op issued");
    repeat (10) @(posedge clk);
    check(!arready && !awready && !wready, "ready before init_done");
    init_done <= 1;
    repeat (2) @(posedge clk);
  endtask

  task automatic set_ideal();
    p_op_ready = 100;
    p_replay = 0;
    p_park = 0;
    ret_delay_max = 0;
    p_rready = 100;
    p_bready = 100;
    p_resp_err = 0;
    p_valid_gap = 0;
  endtask

  task automatic set_stress();
    p_op_ready = 85;
    p_replay = 5;
    p_park = 3;
    ret_delay_max = 12;
    p_rready = 70;
    p_bready = 60;
    p_resp_err = 6;
    p_valid_gap = 30;
  endtask

  // Latency from AR handshake to the first R beat on an idle unit
  task automatic test_latency();
    Burst b;
    set_ideal();
    for (int n = 0; n < 3; n++) begin
      b = new;
      b.id = 8'h11 + n;
      b.addr = 40'h10_0000_0040 + n * 64;
      b.len = 1;
      b.size = 5;
      b.kind = `AKG_BURST_INCR;
      split(b);
      first_r_cycle = -1;
      send(b);
      wait (first_r_cycle >= 0);
      check(first_r_cycle - ar_hs_cycle == 9, $sformatf(
            "read latency %0d cycles, expected 9", first_r_cycle - ar_hs_cycle));
      $display("[%0d] read latency %0d cycles", cyc, first_r_cycle - ar_hs_cycle);
      drain("latency");
    end
  endtask

  // Every type, size and length, at several alignments
  task automatic test_sweep();
    set_stress();
    for (int size = 0; size <= 5; size++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int n = 0; n < 12; n++) begin
          for (int w = 0; w < 2; w++) begin
            automatic Burst b = make_burst(w, 0, $urandom_range(0, 7));
            b.size = size;
            b.kind = kind;
            if (kind == `AKG_BURST_WRAP) begin
              b.len = (2 << (n % 4)) - 1;
              b.addr &= ~((1 << size) - 1);
            end else if (kind == `AKG_BURST_FIXED) b.len = n;
            else begin
              b.len = (n < 4) ? n : $urandom_range(0, (512 >> size) - 1);
              b.addr[11:0] = (n % 3 == 0) ? 12'h100 : 12'($urandom_range(0, 1023));
            end
            b.wlast_at = b.len;
            b.wd.delete();
            b.ws.delete();
            for (int k = 0; k <= b.len; k++) begin
              bit [255:0] d;
              for (int i = 0; i < 8; i++) d[i*32+:32] = $urandom;
              b.wd.push_back(d);
              b.ws.push_back(($urandom_range(0, 2) == 0) ? $urandom : 32'hffff_ffff);
            end
            split(b);
            check(!b.bad, "sweep burst is legal");
            send(b);
          end
        end
      end
    end
    drain("sweep");
  endtask

  // Every protocol check, on reads and on writes
  task automatic test_malformed();
    set_stress();
    for (int kind = 1; kind <= 10; kind++) begin
      for (int n = 0; n < 6; n++) begin
        for (int w = 0; w < 2; w++) begin
          Burst b;
          if (!w && kind >= 8 && kind != 7) continue;
          if ((kind == 7 || kind == 8) && PARTS == 4) continue;
          b = make_burst(w, kind, $urandom_range(0, 3));
          check(b.bad, $sformatf("case %0d is malformed", kind));
          send(b);
          // A legal burst of the same ID right behind it
          send(make_burst(w, 0, b.id));
        end
      end
    end
    drain("malformed");
  endtask

  // Mixed random traffic
  task automatic test_random(int count, int id_range);
    set_stress();
    gen_random(count, id_range);
    drain("random");
  endtask

  task automatic gen_random(int count, int id_range);
    for (int n = 0; n < count && !stop_gen; n++) begin
      automatic int mal = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 10) : 0;
      automatic bit w = $urandom_range(0, 1);
      Burst b;
      if (!w && mal >= 8) mal = 0;
      if ((mal == 7 || mal == 8) && PARTS == 4) mal = 0;
      b = make_burst(w, mal, $urandom_range(0, id_range));
      send(b);
      if ($urandom_range(0, 3) == 0) @(posedge clk);
      while (outstanding > 90 && !stop_gen) @(posedge clk);
    end
  endtask

  // Reset in mid-traffic, then traffic again from the first cycles after it
  task automatic test_reset();
    set_stress();
    fork
      gen_random(100000, 7);
    join_none
    repeat (1500) @(posedge clk);
    stop_gen = 1;
    @(posedge clk);
    rst_n <= 0;
    @(posedge clk);
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    r_exp.delete();
    b_exp.delete();
    rd_ops.delete();
    wr_ops.delete();
    rd_bursts_of_op.delete();
    err_exp.delete();
    rd_busy.delete();
    wr_busy.delete();
    outstanding = 0;
    aw_hs_count = 0;
    wlast_hs_count = 0;
    repeat (4) @(posedge clk);
    // Writes already in the array survive a reset of the front alone
    ref_mem  = arr_mem;
    stop_gen = 0;
    rst_n <= 1;
    begin
      Burst b = make_burst(0, 0, 8'h3c);
      send(b);
    end
    drain("first read after reset");
    test_random(300, 7);
  endtask

  // A WRAP read that starts mid-line reads its first line in its first and last ops. Send a
  // write to that line a few cycles after the AR, so that its op is ready while the read splits.
  task automatic test_revisit(bit stress);
    if (stress) set_stress();
    else set_ideal();
    for (int n = 0; n < 48; n++) begin
      automatic Burst r = new;
      automatic Burst w = new;
      r.id = 8'h40;
      r.size = 5;
      r.kind = `AKG_BURST_WRAP;
      r.len = (n % 3 == 0) ? 3 : ((n % 3 == 1) ? 7 : 15);
      r.addr = 40'h00_0003_0000 + n * 1024 + 32;
      r.wlast_at = r.len;
      split(r);
      check(r.ops[0].line == r.ops[$].line, "revisit read comes back to its first line");

      // Write the bytes the line already holds, so the read data stays predictable
      w.write = 1;
      w.id = 8'h50;
      w.size = 5;
      w.kind = `AKG_BURST_INCR;
      w.len = 0;
      w.addr = {r.addr[39:6], 6'd0} + (n % 2) * 32;
      w.wlast_at = 0;
      begin
        bit [255:0] d;
        for (int i = 0; i < 32; i++) d[i*8+:8] = ref_rd(w.addr + i);
        w.wd.push_back(d);
        w.ws.push_back(32'hffff_ffff);
      end
      split(w);

      // Queue both directly, since send() keeps reads and writes of one line apart
      mark(r, 1);
      mark(w, 1);
      outstanding += 2;
      ar_q.push_back(r);
      repeat (n % 8) @(posedge clk);
      aw_q.push_back(w);
      w_q.push_back(w);
      while (outstanding > 0) @(posedge clk);
    end
    drain(stress ? "revisit under stress" : "revisit");
  endtask

  // Read hit bandwidth with random IDs
  task automatic test_bandwidth();
    real rate;
    set_ideal();
    r_first_cycle = -1;
    r_beats = 0;
    for (int n = 0; n < 1500; n++) begin
      automatic Burst b = new;
      b.id   = $urandom;
      b.size = 5;
      b.kind = `AKG_BURST_INCR;
      b.len  = $urandom_range(0, 3);
      b.addr = {24'h0000_02, 4'($urandom_range(0, 15)), 12'($urandom_range(0, 123) * 32)};
      split(b);
      send(b);
    end
    drain("bandwidth");
    rate = 32.0 * r_beats / (r_last_cycle - r_first_cycle + 1);
    $display("[%0d] read bandwidth %0.2f bytes per cycle over %0d beats", cyc, rate, r_beats);
    check(rate >= 28.0, $sformatf("read bandwidth %0.2f below 28 bytes per cycle", rate));
  endtask

  initial begin
    cyc = 0;
    n_pass = 0;
    n_fail = 0;
    first_r_cycle = -1;
    r_first_cycle = -1;
    $display("front unit test: reset");
    do_reset();
    $display("[%0d] latency", cyc);
    test_latency();
    $display("[%0d] sweep of burst shapes", cyc);
    test_sweep();
    $display("[%0d] malformed bursts", cyc);
    test_malformed();
    $display("[%0d] random traffic, few IDs", cyc);
    test_random(600, 3);
    $display("[%0d] random traffic, many IDs", cyc);
    test_random(600, 255);
    $display("[%0d] write to the first line of a WRAP read", cyc);
    test_revisit(0);
    test_revisit(1);
    $display("[%0d] reset in mid-traffic", cyc);
    test_reset();
    $display("[%0d] bandwidth", cyc);
    test_bandwidth();
    $display("[%0d] random traffic with buffer bit flips", cyc);
    p_flip = 5;
    test_random(600, 255);
    p_flip = 0;
    $display("  %0d read data buffer rows and %0d write data buffer rows flipped", n_flip_rdb,
             n_flip_wdb);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail > 0) $fatal(1, "front unit test failed");
    $finish;
  end

endmodule
