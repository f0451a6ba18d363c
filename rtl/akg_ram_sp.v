// Single-port RAM wrapper
module akg_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

`ifdef AKG_SRAM_MACROS
  // List the platform macros
  localparam MACRO_2048X39 = 0;
  localparam MACRO_128X64 = 1;
  localparam MACRO_COUNT = 2;

  function integer macro_depth;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_depth = 128;
      default: macro_depth = 2048;
    endcase
  endfunction

  function integer macro_width;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_width = 64;
      default: macro_width = 39;
    endcase
  endfunction

  // Areas are in units of 0.01 um2 and include the 2 um placement halo on each side.
  function integer macro_area;
    input integer macro;
    case (macro)
      MACRO_128X64: macro_area = 53043;
      default: macro_area = 415070;
    endcase
  endfunction

  // Pick the smallest tiling
  function integer macro_choice;
    input integer depth;
    input integer width;
    integer macro;
    integer cost;
    integer best_cost;
    begin
      macro_choice = 0;
      best_cost = 0;
      for (macro = 0; macro < MACRO_COUNT; macro = macro + 1) begin
        cost = ((depth + macro_depth(macro) - 1) / macro_depth(macro)) *
            ((width + macro_width(macro) - 1) / macro_width(macro)) * macro_area(macro);
        if (macro == 0 || cost < best_cost) begin
          macro_choice = macro;
          best_cost = cost;
        end
      end
    end
  endfunction

  genvar tile_r;
  genvar tile_c;
`endif

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Use macros above 4,096 bits
`ifdef AKG_SRAM_MACROS
  localparam USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (!USE_MACROS) begin : g_model
      reg [WIDTH-1:0] array_out;

      // Access the array
      always @(posedge clk) begin
        if (en && we) mem[addr] <= wdata;
        if (en && !we) array_out <= mem[addr];
      end

      // Register read data
      always @(posedge clk) begin
        rdata <= array_out;
      end
    end
  endgenerate

`ifdef AKG_SRAM_MACROS
  generate
    if (USE_MACROS) begin : g_macro
      localparam MACRO = macro_choice(DEPTH, WIDTH);
      localparam TILE_DEPTH = macro_depth(MACRO);
      localparam TILE_WIDTH = macro_width(MACRO);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam LINE_W = COLS * TILE_WIDTH;

      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] tile_row;
      reg [LINE_W-1:0] tile_wdata;
      wire [ROWS*LINE_W-1:0] tile_rdata;
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;

      // Split the address
      if (ROWS > 1) begin : g_rows
        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign tile_row  = addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        reg [TILE_ADDR_W-1:0] addr_pad;

        always @* begin
          addr_pad = {TILE_ADDR_W{1'b0}};
          addr_pad[ADDR_W-1:0] = addr;
        end

        assign tile_addr = addr_pad;
        assign tile_row  = {ROW_W{1'b0}};
      end

      // Pad the write data
      always @* begin
        tile_wdata = {LINE_W{1'b0}};
        tile_wdata[WIDTH-1:0] = wdata;
      end

      // Tile the macros
      for (tile_r = 0; tile_r < ROWS; tile_r = tile_r + 1) begin : g_row
        wire tile_ce = en && tile_row == tile_r;

        for (tile_c = 0; tile_c < COLS; tile_c = tile_c + 1) begin : g_col
          if (MACRO == MACRO_2048X39) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[tile_r*LINE_W+tile_c*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wdata[tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[tile_r*LINE_W+tile_c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // Register the row that was read
      // The macro gives its data one cycle after the address, and this register adds the second
      // cycle. It loads only after a read, to hold its value between reads like the model.
      always @(posedge clk) begin
        read_reg <= en && !we;
        if (en && !we) read_row_reg <= tile_row;
        if (read_reg) rdata <= tile_rdata[read_row_reg*LINE_W+:WIDTH];
      end
    end
  endgenerate
`endif

  // The integer task arguments are wider than any row or bit index.
  /* verilator lint_off UNUSEDSIGNAL */
`ifndef SYNTHESIS
  // Inject a bit error
  task flip_bit;
    input integer row;
    input integer bit_index;
    begin
      mem[row][bit_index] = !mem[row][bit_index];
    end
  endtask

  // Overwrite one row
  task poke;
    input integer row;
    input [WIDTH-1:0] value;
    begin
      mem[row] = value;
    end
  endtask

  // Peek at one row
  function [WIDTH-1:0] peek;
    input integer row;
    begin
      peek = mem[row];
    end
  endfunction
`endif
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
