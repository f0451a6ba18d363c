// Fill window monitor
`include "akg_defs.vh"

module akg_fill_window_monitor #(
    parameter WAY_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fe_op_valid,
    input wire tp_op_ready,
    input wire [`AKG_LINE_W-1:0] fe_op_line,
    input wire tp_cmt_valid,
    input wire tp_cmt_replay,
    input wire tp_fill_grant,
    input wire [`AKG_LINE_W-1:0] ms_fill_line,
    input wire [WAY_W-1:0] ms_fill_way,
    input wire ms_fill_noalloc,
    input wire tp_fill_cmt_valid
);
  import akg_test_pkg::*;

  longint unsigned cycle = 0;

  // Sample in the middle of the clock, as the commit monitor does
  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) akg_fill_window::observe_reset();
    else
      akg_fill_window::observe(cycle, fe_op_valid && tp_op_ready, fe_op_line, tp_cmt_valid, tp_cmt_replay,
                               tp_fill_grant, ms_fill_noalloc, ms_fill_line, int'(ms_fill_way), tp_fill_cmt_valid);
  end
endmodule

bind akg_tagpipe akg_fill_window_monitor #(
    .WAY_W(WAY_W)
) u_fill_window (
    .clk              (clk),
    .rst_n            (rst_n),
    .fe_op_valid      (fe_op_valid),
    .tp_op_ready      (tp_op_ready),
    .fe_op_line       (fe_op_line),
    .tp_cmt_valid     (tp_cmt_valid),
    .tp_cmt_replay    (tp_cmt_replay),
    .tp_fill_grant    (tp_fill_grant),
    .ms_fill_line     (ms_fill_line),
    .ms_fill_way      (ms_fill_way),
    .ms_fill_noalloc  (ms_fill_noalloc),
    .tp_fill_cmt_valid(tp_fill_cmt_valid)
);
