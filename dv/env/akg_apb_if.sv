// Register port

`timescale 1ns / 1ps

interface akg_apb_if (
    input logic clk,
    input logic rst_n
);
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking drv_cb @(posedge clk);
    default input #1step output #1;
    output paddr, psel, penable, pwrite, pwdata, pstrb, pprot;
    input pready, prdata, pslverr, cycle;
  endclocking

  clocking mon_cb @(posedge clk);
    default input #1step;
    input paddr, psel, penable, pwrite, pwdata, pstrb, pprot, pready, prdata, pslverr, irq, rst_n, cycle;
  endclocking
endinterface
