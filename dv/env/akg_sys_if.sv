// Clock, reset and cycle count

`timescale 1ns / 1ps

interface akg_sys_if (
    input logic clk
);
  logic rst_n;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  clocking cb @(posedge clk);
    default input #1step output #1;
    output rst_n;
    input cycle;
  endclocking
endinterface
