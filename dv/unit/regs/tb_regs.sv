// Register block unit testbench
`timescale 1ns / 1ps
module tb_regs;
  localparam MAX_CYCLES = 400000;

  reg clk = 1'b0;
  always #5 clk = !clk;

  wire large_done;
  wire small_done;
  integer large_passed;
  integer large_failed;
  integer small_passed;
  integer small_failed;

  tb_regs_env #(
      .WAYS (16),
      .SETS (2048),
      .MSHRS(32),
      .WBUFS(16),
      .PARTS(4),
      .NAME ("large"),
      .SEED (1)
  ) u_large (
      .clk(clk),
      .done(large_done),
      .passed(large_passed),
      .failed(large_failed)
  );

  tb_regs_env #(
      .WAYS (8),
      .SETS (1024),
      .MSHRS(16),
      .WBUFS(8),
      .PARTS(2),
      .NAME ("small"),
      .SEED (2)
  ) u_small (
      .clk(clk),
      .done(small_done),
      .passed(small_passed),
      .failed(small_failed)
  );

  // Stop a hung run
  integer cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    wait (large_done === 1'b1 && small_done === 1'b1);
    $display("%0d passed, %0d failed", large_passed + small_passed, large_failed + small_failed);
    if (large_failed + small_failed > 0) $fatal(1, "register tests failed");
    $finish;
  end

endmodule
