// Error log
`include "akg_defs.vh"

module akg_regs_errlog #(
    parameter SOURCES = 12,
    parameter COUNT_WORDS = (1 << `AKG_ERR_W) / 2
) (
    input wire clk,
    input wire rst_n,
    input wire [SOURCES-1:0] err_valid,
    input wire [SOURCES*`AKG_ERR_W-1:0] err_code,
    input wire [SOURCES*`AKG_ADDR_W-1:0] err_addr,
    input wire status_clear,
    input wire [COUNT_WORDS-1:0] count_clear,
    output wire event_seen,
    output wire status_valid,
    output wire status_overflow,
    output wire [`AKG_ERR_W-1:0] status_class,
    output wire [`AKG_ADDR_W-1:0] status_addr,
    output wire [COUNT_WORDS*32-1:0] count_words
);

  localparam integer CLASSES = 1 << `AKG_ERR_W;
  localparam integer COUNT_W = 16;
  localparam integer INC_W = $clog2(SOURCES + 1);
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  // Register the sources, dropping class 0, which names no error
  reg [SOURCES-1:0] in_valid_reg;
  reg [SOURCES*`AKG_ERR_W-1:0] in_code_reg;
  reg [SOURCES*`AKG_ADDR_W-1:0] in_addr_reg;
  integer s;

  always @(posedge clk) begin
    if (!rst_n) in_valid_reg <= {SOURCES{1'b0}};
    else
      for (s = 0; s < SOURCES; s = s + 1)
      in_valid_reg[s] <= err_valid[s] && err_code[s*`AKG_ERR_W+:`AKG_ERR_W] != `AKG_ERR_NONE;
  end

  always @(posedge clk) begin
    in_code_reg <= err_code;
    in_addr_reg <= err_addr;
  end

  // Pick the lowest source
  reg [`AKG_ERR_W-1:0] first_code;
  reg [`AKG_ADDR_W-1:0] first_addr;
  reg [SOURCES-1:0] others;

  always @* begin
    first_code = `AKG_ERR_NONE;
    first_addr = {`AKG_ADDR_W{1'b0}};
    for (s = SOURCES - 1; s >= 0; s = s - 1)
    if (in_valid_reg[s]) begin
      first_code = in_code_reg[s*`AKG_ERR_W+:`AKG_ERR_W];
      first_addr = in_addr_reg[s*`AKG_ADDR_W+:`AKG_ADDR_W];
    end
    others = in_valid_reg & (in_valid_reg - 1'b1);
  end

  wire any_event = |in_valid_reg;

  // Capture the first error
  reg valid_reg;
  reg overflow_reg;
  reg [`AKG_ERR_W-1:0] class_reg;
  reg [`AKG_ADDR_W-1:0] addr_reg;
  wire valid_kept = valid_reg && !status_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      overflow_reg <= 1'b0;
      class_reg <= `AKG_ERR_NONE;
      addr_reg <= {`AKG_ADDR_W{1'b0}};
    end else if (any_event && !valid_kept) begin
      valid_reg <= 1'b1;
      overflow_reg <= |others;
      class_reg <= first_code;
      addr_reg <= first_addr;
    end else if (any_event) begin
      overflow_reg <= 1'b1;
    end else if (status_clear) begin
      valid_reg <= 1'b0;
      overflow_reg <= 1'b0;
      class_reg <= `AKG_ERR_NONE;
      addr_reg <= {`AKG_ADDR_W{1'b0}};
    end
  end

  // Count the events of each class
  function [4:0] count_ones;
    input [15:0] bits;
    reg [15:0] pairs;
    reg [11:0] quads;
    reg [7:0] octets;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) pairs[2*i+:2] = bits[2*i] + bits[2*i+1];
      for (i = 0; i < 4; i = i + 1) quads[3*i+:3] = pairs[4*i+:2] + pairs[4*i+2+:2];
      for (i = 0; i < 2; i = i + 1) octets[4*i+:4] = quads[6*i+:3] + quads[6*i+3+:3];
      count_ones = octets[3:0] + octets[7:4];
    end
  endfunction

  reg [INC_W-1:0] inc_reg[1:CLASSES-1];
  reg [4:0] inc_next[1:CLASSES-1];
  reg [15:0] class_hits;
  integer c;

  always @* begin
    for (c = 1; c < CLASSES; c = c + 1) begin
      class_hits = 16'd0;
      for (s = 0; s < SOURCES; s = s + 1)
      class_hits[s] = in_valid_reg[s] && in_code_reg[s*`AKG_ERR_W+:`AKG_ERR_W] == c[`AKG_ERR_W-1:0];
      inc_next[c] = count_ones(class_hits);
    end
  end

  always @(posedge clk) begin
    if (!rst_n)
      for (c = 1; c < CLASSES; c = c + 1) inc_reg[c] <= {INC_W{1'b0}};
    else
      for (c = 1; c < CLASSES; c = c + 1) inc_reg[c] <= inc_next[c][INC_W-1:0];
  end

  // Add and saturate
  reg [COUNT_W-1:0] count_reg[1:CLASSES-1];

  genvar gc;
  generate
    for (gc = 1; gc < CLASSES; gc = gc + 1) begin : g_class
      wire [COUNT_W:0] sum = {1'b0, count_reg[gc]} + {{(COUNT_W + 1 - INC_W) {1'b0}}, inc_reg[gc]};

      always @(posedge clk) begin
        if (!rst_n) count_reg[gc] <= {COUNT_W{1'b0}};
        else if (count_clear[gc/2]) count_reg[gc] <= {{(COUNT_W - INC_W) {1'b0}}, inc_reg[gc]};
        else count_reg[gc] <= sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
      end
    end

    for (gc = 0; gc < COUNT_WORDS; gc = gc + 1) begin : g_word
      if (gc == 0) begin : g_first
        assign count_words[31:0] = {count_reg[1], {COUNT_W{1'b0}}};
      end else begin : g_pair
        assign count_words[gc*32+:32] = {count_reg[2*gc+1], count_reg[2*gc]};
      end
    end
  endgenerate

  assign event_seen = any_event;
  assign status_valid = valid_reg;
  assign status_overflow = overflow_reg;
  assign status_class = class_reg;
  assign status_addr = addr_reg;

endmodule
