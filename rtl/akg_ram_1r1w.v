// Two-port RAM wrapper, one read and one write port
module akg_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH    = 64,
    parameter READ_REG = 1,
    parameter ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

`ifdef AKG_SRAM_MACROS
  // Tiling macros
  localparam MACRO_128X64 = 0;
  localparam MACRO_64X64 = 1;
  localparam MACRO_32X46 = 2;
  localparam MACRO_COUNT = 3;

  function integer macro_depth;
    input integer macro;
    case (macro)
      MACRO_64X64: macro_depth = 64;
      MACRO_32X46: macro_depth = 32;
      default: macro_depth = 128;
    endcase
  endfunction

  function integer macro_width;
    input integer macro;
    case (macro)
      MACRO_32X46: macro_width = 46;
      default: macro_width = 64;
    endcase
  endfunction

  // Macro area in units of 0.01 um2, with the 2 um placement halo on each side
  function integer macro_area;
    input integer macro;
    case (macro)
      MACRO_64X64: macro_area = 39552;
      MACRO_32X46: macro_area = 20966;
      default: macro_area = 46474;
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

  // Map large arrays to macros
  // Arrays over 4,096 bits become platform macros in synthesis.
`ifdef AKG_SRAM_MACROS
  localparam USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (!USE_MACROS) begin : g_model
      reg [WIDTH-1:0] array_out;

      // Access array
      // A read and a write of one row in the same cycle return an unknown row, because the
      // platform's macros do not define that case. Verilator has no X, so it gets a random row.
      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) array_out <= mem[rd_addr];
`ifndef SYNTHESIS
        if (rd_en && wr_en && rd_addr == wr_addr) array_out <= collision_row(0);
`endif
      end

      // Register read data
      if (READ_REG != 0) begin : g_read_reg
        always @(posedge clk) begin
          rd_data <= array_out;
        end
      end else begin : g_read_array
        always @(*) begin
          rd_data = array_out;
        end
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

      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [ROW_W-1:0] tile_rd_row;
      wire [ROW_W-1:0] tile_wr_row;
      reg [LINE_W-1:0] tile_wr_data;
      wire [ROWS*LINE_W-1:0] tile_rd_data;
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;

      // Split the addresses
      if (ROWS > 1) begin : g_rows
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
        assign tile_rd_row  = rd_addr[ADDR_W-1:TILE_ADDR_W];
        assign tile_wr_row  = wr_addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_one_row
        reg [TILE_ADDR_W-1:0] rd_addr_pad;
        reg [TILE_ADDR_W-1:0] wr_addr_pad;

        always @* begin
          rd_addr_pad = {TILE_ADDR_W{1'b0}};
          wr_addr_pad = {TILE_ADDR_W{1'b0}};
          rd_addr_pad[ADDR_W-1:0] = rd_addr;
          wr_addr_pad[ADDR_W-1:0] = wr_addr;
        end

        assign tile_rd_addr = rd_addr_pad;
        assign tile_wr_addr = wr_addr_pad;
        assign tile_rd_row  = {ROW_W{1'b0}};
        assign tile_wr_row  = {ROW_W{1'b0}};
      end

      // Pad the write data to whole macros
      always @* begin
        tile_wr_data = {LINE_W{1'b0}};
        tile_wr_data[WIDTH-1:0] = wr_data;
      end

      // Build the array from macro tiles
      // Both macro clocks come from clk, and the bit mask is held open because
      // every write covers the whole row.
      for (tile_r = 0; tile_r < ROWS; tile_r = tile_r + 1) begin : g_row
        wire tile_ren = rd_en && tile_rd_row == tile_r;
        wire tile_wen = wr_en && tile_wr_row == tile_r;

        for (tile_c = 0; tile_c < COLS; tile_c = tile_c + 1) begin : g_col
          if (MACRO == MACRO_128X64) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .ren_in(tile_ren),
                .raddr_in(tile_rd_addr),
                .rdata_out(tile_rd_data[tile_r*LINE_W+tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk(clk),
                .wen_in(tile_wen),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end else if (MACRO == MACRO_64X64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .ren_in(tile_ren),
                .raddr_in(tile_rd_addr),
                .rdata_out(tile_rd_data[tile_r*LINE_W+tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk(clk),
                .wen_in(tile_wen),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .ren_in(tile_ren),
                .raddr_in(tile_rd_addr),
                .rdata_out(tile_rd_data[tile_r*LINE_W+tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk(clk),
                .wen_in(tile_wen),
                .waddr_in(tile_wr_addr),
                .wdata_in(tile_wr_data[tile_c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in({TILE_WIDTH{1'b1}})
            );
          end
        end
      end

      // Register the macro row read
      // The macro gives its data one cycle after the address, and this
      // register makes the second cycle. It loads only after a read, so it
      // holds its value between reads like the behavioral model.
      always @(posedge clk) begin
        read_reg <= rd_en;
        if (rd_en) read_row_reg <= tile_rd_row;
      end

      if (READ_REG != 0) begin : g_read_reg
        always @(posedge clk) begin
          if (read_reg) rd_data <= tile_rd_data[read_row_reg*LINE_W+:WIDTH];
        end
      end else begin : g_read_array
        always @(*) begin
          rd_data = tile_rd_data[read_row_reg*LINE_W+:WIDTH];
        end
      end
    end
  endgenerate
`endif

  // The integer task arguments are wider than any row or bit index.
  /* verilator lint_off UNUSEDSIGNAL */
`ifndef SYNTHESIS
  // Make the row a colliding read returns
  // The random row comes from a stream of its own, so that it leaves the testbench's
  // random sequence as it is.
  integer collision_seed;

  function [WIDTH-1:0] collision_row;
    input integer unused;
    integer k;
    reg [31:0] bits;
    begin
      collision_row = {WIDTH{1'bx}};
`ifdef VERILATOR
      bits = 32'd0;
      for (k = 0; k < WIDTH; k = k + 1) begin
        if (k % 32 == 0) bits = $random(collision_seed);
        collision_row[k] = bits[k%32];
      end
`endif
    end
  endfunction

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
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
