// Slice AXI manager port

`timescale 1ns / 1ps

interface akg_m_axi_if (
    input logic clk,
    input logic rst_n
);
  logic [5:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic arvalid;
  logic arready;
  logic [5:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [5:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic awuser;
  logic awvalid;
  logic awready;
  logic [255:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [5:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking mem_cb @(posedge clk);
    default input #1step output #1;
    input arid, araddr, arlen, arsize, arburst, arvalid, rready;
    input awid, awaddr, awlen, awsize, awburst, awuser, awvalid;
    input wdata, wstrb, wlast, wvalid, bready;
    output arready, awready, wready;
    output rid, rdata, rresp, rlast, rvalid;
    output bid, bresp, bvalid;
    input cycle, rst_n;
  endclocking
endinterface
