// Single-port RAM wrapper
module akg_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] array_out;

  // Access array
  always @(posedge clk) begin
    if (en && we) mem[addr] <= wdata;
    if (en && !we) array_out <= mem[addr];
  end

  // Register read data
  always @(posedge clk) begin
    rdata <= array_out;
  end

`ifndef SYNTHESIS
  // Invert one stored bit for error injection
  task flip_bit;
    input integer row;
    input integer bit_index;
    begin
      mem[row][bit_index] = !mem[row][bit_index];
    end
  endtask

  // Overwrite one row from the testbench
  task poke;
    input integer row;
    input [WIDTH-1:0] value;
    begin
      mem[row] = value;
    end
  endtask

  // Read one row without a port access
  function [WIDTH-1:0] peek;
    input integer row;
    begin
      peek = mem[row];
    end
  endfunction
`endif

endmodule
