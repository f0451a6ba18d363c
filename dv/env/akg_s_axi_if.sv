// Slice AXI subordinate port

`timescale 1ns / 1ps

interface akg_s_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [7:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic [4:0] awuser;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [7:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [7:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic [1:0] aruser;
  logic arvalid;
  logic arready;
  logic [7:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Count clock cycles for time stamps
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awvalid;
    output wdata, wstrb, wlast, wvalid, bready;
    output arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser, arvalid;
    output rready;
    input awready, wready, arready, bvalid, bid, bresp, rvalid, rid, rdata, rresp, rlast;
    input cycle, rst_n;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos, awuser, awvalid;
    input awready, wdata, wstrb, wlast, wvalid, wready, bid, bresp, bvalid, bready;
    input arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos, aruser, arvalid;
    input arready, rid, rdata, rresp, rlast, rvalid, rready;
    input cycle, rst_n;
  endclocking
endinterface
