// Two-port RAM wrapper, one read and one write port
module akg_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] array_out;

  // Access array
  // A read and a write to one row in the same cycle return the old row.
  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
    if (rd_en) array_out <= mem[rd_addr];
  end

  // Register read data
  always @(posedge clk) begin
    rd_data <= array_out;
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
