// Partition event counters
`include "akg_defs.vh"

module akg_regs_counters #(
    parameter PARTS = 4
) (
    input wire clk,
    input wire rst_n,
    input wire tp_evt_valid,
    input wire [`AKG_PART_W-1:0] tp_evt_part,
    input wire tp_evt_hit,
    input wire tp_evt_evict,
    input wire tp_evt_wback,
    input wire maint_wback,
    input wire [`AKG_PART_W-1:0] maint_part,
    input wire [PARTS*4-1:0] count_clear,
    output wire [PARTS*4*32-1:0] count_values
);

  localparam integer KINDS = 4;
  localparam integer KIND_HIT = 0;
  localparam integer KIND_MISS = 1;
  localparam integer KIND_EVICT = 2;
  localparam integer KIND_WBACK = 3;
  localparam integer HALF = 16;

  // Register the events
  reg evt_valid_reg;
  reg [`AKG_PART_W-1:0] evt_part_reg;
  reg evt_hit_reg;
  reg evt_evict_reg;
  reg evt_wback_reg;
  reg maint_wback_reg;
  reg [`AKG_PART_W-1:0] maint_part_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      evt_valid_reg <= 1'b0;
      maint_wback_reg <= 1'b0;
    end else begin
      evt_valid_reg <= tp_evt_valid;
      maint_wback_reg <= maint_wback;
    end
  end

  always @(posedge clk) begin
    evt_part_reg <= tp_evt_part;
    evt_hit_reg <= tp_evt_hit;
    evt_evict_reg <= tp_evt_evict;
    evt_wback_reg <= tp_evt_wback;
    maint_part_reg <= maint_part;
  end

  // Count per partition and kind
  genvar gp;
  genvar gk;
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
      localparam [`AKG_PART_W-1:0] PART_ID = gp;
      wire front = evt_valid_reg && evt_part_reg == PART_ID;
      wire maint = maint_wback_reg && maint_part_reg == PART_ID;
      wire front_wback = front && evt_wback_reg;
      wire [1:0] inc[0:KINDS-1];

      assign inc[KIND_HIT] = {1'b0, front && evt_hit_reg};
      assign inc[KIND_MISS] = {1'b0, front && !evt_hit_reg};
      assign inc[KIND_EVICT] = {1'b0, front && evt_evict_reg};
      assign inc[KIND_WBACK] = {front_wback && maint, front_wback ^ maint};

      for (gk = 0; gk < KINDS; gk = gk + 1) begin : g_kind
        reg [1:0] inc_reg;
        reg [31:0] count_reg;

        always @(posedge clk) begin
          if (!rst_n) inc_reg <= 2'd0;
          else inc_reg <= inc[gk];
        end

        // Add the halves side by side, the upper one taking a carry found by an all-ones test
        wire low_carry = inc_reg[1] ? &count_reg[HALF-1:1] : inc_reg[0] && &count_reg[HALF-1:0];
        wire [HALF-1:0] low_sum = count_reg[HALF-1:0] + {{(HALF - 2) {1'b0}}, inc_reg};
        wire [HALF-1:0] high_sum = count_reg[31:HALF] + {{(HALF - 1) {1'b0}}, low_carry};

        // Restart from this cycle's events on a clear
        always @(posedge clk) begin
          if (!rst_n) count_reg <= 32'd0;
          else if (count_clear[gp*KINDS+gk]) count_reg <= {30'd0, inc_reg};
          else count_reg <= {high_sum, low_sum};
        end

        assign count_values[(gp*KINDS+gk)*32+:32] = count_reg;
      end
    end
  endgenerate

endmodule
