// Slice testbench top

`timescale 1ns / 1ps

`ifdef AKG_BUILD_SMALL
`define AKG_TB_WAYS 8
`define AKG_TB_SETS 1024
`define AKG_TB_MSHRS 16
`define AKG_TB_WBUFS 8
`define AKG_TB_PARTS 2
`else
`define AKG_TB_WAYS 16
`define AKG_TB_SETS 2048
`define AKG_TB_MSHRS 32
`define AKG_TB_WBUFS 16
`define AKG_TB_PARTS 4
`endif

module akg_tb #(
    parameter WAYS = `AKG_TB_WAYS,
    parameter SETS = `AKG_TB_SETS,
    parameter MSHRS = `AKG_TB_MSHRS,
    parameter WBUFS = `AKG_TB_WBUFS,
    parameter PARTS = `AKG_TB_PARTS
);
  import akg_dv_pkg::*;
  import akg_test_pkg::*;

  logic clk = 0;
  always #5 clk = ~clk;

  akg_sys_if sys (.clk(clk));
  akg_s_axi_if s_axi (
      .clk(clk),
      .rst_n(sys.rst_n)
  );
  akg_m_axi_if m_axi (
      .clk(clk),
      .rst_n(sys.rst_n)
  );
  akg_apb_if apb (
      .clk(clk),
      .rst_n(sys.rst_n)
  );

`ifdef AKG_SELFTEST
  akg_selftest_slc #(
`else
  akg_slc #(
`endif
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) dut (
      .clk(clk),
      .rst_n(sys.rst_n),
      .s_axi_awid(s_axi.awid),
      .s_axi_awaddr(s_axi.awaddr),
      .s_axi_awlen(s_axi.awlen),
      .s_axi_awsize(s_axi.awsize),
      .s_axi_awburst(s_axi.awburst),
      .s_axi_awlock(s_axi.awlock),
      .s_axi_awcache(s_axi.awcache),
      .s_axi_awprot(s_axi.awprot),
      .s_axi_awqos(s_axi.awqos),
      .s_axi_awuser(s_axi.awuser),
      .s_axi_awvalid(s_axi.awvalid),
      .s_axi_awready(s_axi.awready),
      .s_axi_wdata(s_axi.wdata),
      .s_axi_wstrb(s_axi.wstrb),
      .s_axi_wlast(s_axi.wlast),
      .s_axi_wvalid(s_axi.wvalid),
      .s_axi_wready(s_axi.wready),
      .s_axi_bid(s_axi.bid),
      .s_axi_bresp(s_axi.bresp),
      .s_axi_bvalid(s_axi.bvalid),
      .s_axi_bready(s_axi.bready),
      .s_axi_arid(s_axi.arid),
      .s_axi_araddr(s_axi.araddr),
      .s_axi_arlen(s_axi.arlen),
      .s_axi_arsize(s_axi.arsize),
      .s_axi_arburst(s_axi.arburst),
      .s_axi_arlock(s_axi.arlock),
      .s_axi_arcache(s_axi.arcache),
      .s_axi_arprot(s_axi.arprot),
      .s_axi_arqos(s_axi.arqos),
      .s_axi_aruser(s_axi.aruser),
      .s_axi_arvalid(s_axi.arvalid),
      .s_axi_arready(s_axi.arready),
      .s_axi_rid(s_axi.rid),
      .s_axi_rdata(s_axi.rdata),
      .s_axi_rresp(s_axi.rresp),
      .s_axi_rlast(s_axi.rlast),
      .s_axi_rvalid(s_axi.rvalid),
      .s_axi_rready(s_axi.rready),
      .m_axi_arid(m_axi.arid),
      .m_axi_araddr(m_axi.araddr),
      .m_axi_arlen(m_axi.arlen),
      .m_axi_arsize(m_axi.arsize),
      .m_axi_arburst(m_axi.arburst),
      .m_axi_arlock(m_axi.arlock),
      .m_axi_arcache(m_axi.arcache),
      .m_axi_arprot(m_axi.arprot),
      .m_axi_arqos(m_axi.arqos),
      .m_axi_arvalid(m_axi.arvalid),
      .m_axi_arready(m_axi.arready),
      .m_axi_rid(m_axi.rid),
      .m_axi_rdata(m_axi.rdata),
      .m_axi_rresp(m_axi.rresp),
      .m_axi_rlast(m_axi.rlast),
      .m_axi_rvalid(m_axi.rvalid),
      .m_axi_rready(m_axi.rready),
      .m_axi_awid(m_axi.awid),
      .m_axi_awaddr(m_axi.awaddr),
      .m_axi_awlen(m_axi.awlen),
      .m_axi_awsize(m_axi.awsize),
      .m_axi_awburst(m_axi.awburst),
      .m_axi_awlock(m_axi.awlock),
      .m_axi_awcache(m_axi.awcache),
      .m_axi_awprot(m_axi.awprot),
      .m_axi_awqos(m_axi.awqos),
      .m_axi_awuser(m_axi.awuser),
      .m_axi_awvalid(m_axi.awvalid),
      .m_axi_awready(m_axi.awready),
      .m_axi_wdata(m_axi.wdata),
      .m_axi_wstrb(m_axi.wstrb),
      .m_axi_wlast(m_axi.wlast),
      .m_axi_wvalid(m_axi.wvalid),
      .m_axi_wready(m_axi.wready),
      .m_axi_bid(m_axi.bid),
      .m_axi_bresp(m_axi.bresp),
      .m_axi_bvalid(m_axi.bvalid),
      .m_axi_bready(m_axi.bready),
      .s_apb_paddr(apb.paddr),
      .s_apb_psel(apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite(apb.pwrite),
      .s_apb_pwdata(apb.pwdata),
      .s_apb_pstrb(apb.pstrb),
      .s_apb_pprot(apb.pprot),
      .s_apb_pready(apb.pready),
      .s_apb_prdata(apb.prdata),
      .s_apb_pslverr(apb.pslverr),
      .irq(apb.irq)
  );

  // Hold reset from time zero until the test releases it
  initial sys.rst_n = 0;

  // End a hung run
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 3_000_000;
    wait (sys.cycle >= limit);
    akg_report::fail($sformatf("watchdog: run exceeded %0d cycles", limit));
    akg_report::summary();
    $fatal(1, "watchdog expired");
  end

  initial begin
    akg_env env;
    akg_test test;
    string name;
    int unsigned seed;
    int unsigned verbosity;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("VERBOSITY=%d", verbosity)) akg_report::verbosity = verbosity;
    env = new(sys, s_axi, m_axi, apb, WAYS, SETS, MSHRS, WBUFS, PARTS);
    test = akg_create_test(name, env);
    if (test == null) begin
      akg_report::fail($sformatf("unknown test %s", name));
      akg_report::summary();
      $fatal(1, "unknown test");
    end
    akg_report::info($sformatf("test %s, build %0d ways %0d sets %0d MSHRs %0d write-back entries %0d partitions",
                               name, WAYS, SETS, MSHRS, WBUFS, PARTS));
    env.start();
    test.start_up();
    test.body();
    env.drain();
    env.finish();
    if (akg_report::failed != 0) $fatal(1, "test %s failed", name);
    $finish;
  end
endmodule
