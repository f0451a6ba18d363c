// Gate-level reset check
`timescale 1ns / 1ps
`include "akg_defs.vh"

module akg_gls_reset_tb #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4,
    parameter RESET_CYCLES = 16,
    parameter CHECK_CYCLES = 12288
);
  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Idle inputs
  reg [`AKG_SID_W-1:0] s_axi_awid = 0;
  reg [`AKG_ADDR_W-1:0] s_axi_awaddr = 0;
  reg [7:0] s_axi_awlen = 0;
  reg [2:0] s_axi_awsize = 0;
  reg [1:0] s_axi_awburst = 0;
  reg s_axi_awlock = 0;
  reg [3:0] s_axi_awcache = 0;
  reg [2:0] s_axi_awprot = 0;
  reg [3:0] s_axi_awqos = 0;
  reg [4:0] s_axi_awuser = 0;
  reg s_axi_awvalid = 0;
  reg [`AKG_BEAT_W-1:0] s_axi_wdata = 0;
  reg [31:0] s_axi_wstrb = 0;
  reg s_axi_wlast = 0;
  reg s_axi_wvalid = 0;
  reg s_axi_bready = 1;
  reg [`AKG_SID_W-1:0] s_axi_arid = 0;
  reg [`AKG_ADDR_W-1:0] s_axi_araddr = 0;
  reg [7:0] s_axi_arlen = 0;
  reg [2:0] s_axi_arsize = 0;
  reg [1:0] s_axi_arburst = 0;
  reg s_axi_arlock = 0;
  reg [3:0] s_axi_arcache = 0;
  reg [2:0] s_axi_arprot = 0;
  reg [3:0] s_axi_arqos = 0;
  reg [1:0] s_axi_aruser = 0;
  reg s_axi_arvalid = 0;
  reg s_axi_rready = 1;
  reg m_axi_arready = 0;
  reg [`AKG_MID_W-1:0] m_axi_rid = 0;
  reg [`AKG_BEAT_W-1:0] m_axi_rdata = 0;
  reg [1:0] m_axi_rresp = 0;
  reg m_axi_rlast = 0;
  reg m_axi_rvalid = 0;
  reg m_axi_awready = 0;
  reg m_axi_wready = 0;
  reg [`AKG_MID_W-1:0] m_axi_bid = 0;
  reg [1:0] m_axi_bresp = 0;
  reg m_axi_bvalid = 0;
  reg [11:0] s_apb_paddr = 0;
  reg s_apb_psel = 0;
  reg s_apb_penable = 0;
  reg s_apb_pwrite = 0;
  reg [31:0] s_apb_pwdata = 0;
  reg [3:0] s_apb_pstrb = 0;
  reg [2:0] s_apb_pprot = 0;

  // Outputs
  wire s_axi_awready;
  wire s_axi_wready;
  wire [`AKG_SID_W-1:0] s_axi_bid;
  wire [1:0] s_axi_bresp;
  wire s_axi_bvalid;
  wire s_axi_arready;
  wire [`AKG_SID_W-1:0] s_axi_rid;
  wire [`AKG_BEAT_W-1:0] s_axi_rdata;
  wire [1:0] s_axi_rresp;
  wire s_axi_rlast;
  wire s_axi_rvalid;
  wire [`AKG_MID_W-1:0] m_axi_arid;
  wire [`AKG_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [`AKG_MID_W-1:0] m_axi_awid;
  wire [`AKG_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_awuser;
  wire m_axi_awvalid;
  wire [`AKG_BEAT_W-1:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;

  always #5 clk = ~clk;

  akg_slc #(
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  // Gather the control outputs
  // A response code counts only while its valid is asserted.
  localparam CONTROLS = 14;
  wire [CONTROLS-1:0] controls = {
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    m_axi_arvalid,
    m_axi_rready,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    s_axi_rvalid === 1'b1 ? s_axi_rlast : 1'b0
  };
  wire [3:0] responses = {s_axi_bvalid === 1'b1 ? s_axi_bresp : 2'b00, s_axi_rvalid === 1'b1 ? s_axi_rresp : 2'b00};

  integer cycle;
  integer unknown_cycles;
  integer unknown_at_start;

  // Report unknown outputs by name
  task report_unknown;
    begin
      $display("[%0d] unknown control output: awready=%b wready=%b bvalid=%b arready=%b rvalid=%b rlast=%b",
               cycle, s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, s_axi_rlast);
      $display("[%0d]   m_arvalid=%b m_rready=%b m_awvalid=%b m_wvalid=%b m_bready=%b", cycle, m_axi_arvalid,
               m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready);
      $display("[%0d]   pready=%b pslverr=%b irq=%b bresp=%b rresp=%b", cycle, s_apb_pready, s_apb_pslverr, irq,
               s_axi_bresp, s_axi_rresp);
    end
  endtask

  // Hold reset from an unknown start, then watch the outputs
  initial begin
    unknown_cycles = 0;
    $display("reset from an unknown state: %0d cycles of reset, then %0d cycles checked", RESET_CYCLES,
             CHECK_CYCLES);

    // Check that the run starts from unknown state
    #1 unknown_at_start = (^controls === 1'bx);
    if (!unknown_at_start) $fatal(1, "every control output is known before reset, so the run did not start from X");
    $display("control outputs unknown before reset, as expected");

    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ((^controls === 1'bx) || (^responses === 1'bx)) begin
        if (unknown_cycles < 4) report_unknown;
        unknown_cycles = unknown_cycles + 1;
      end
      if (cycle % 2048 == 0) $display("[%0d] checking, %0d cycles with unknown outputs so far", cycle, unknown_cycles);
    end
    if (unknown_cycles == 0) begin
      $display("%0d passed, 0 failed", CHECK_CYCLES);
      $finish;
    end
    $display("%0d passed, %0d failed", CHECK_CYCLES - unknown_cycles, unknown_cycles);
    $fatal(1, "control outputs unknown in %0d cycles after reset", unknown_cycles);
  end
endmodule
