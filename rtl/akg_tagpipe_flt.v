// Failed-line table
`include "akg_defs.vh"

module akg_tagpipe_flt #(
    parameter ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire wb_fail_valid,
    input wire [`AKG_LINE_W-1:0] wb_fail_line,
    input wire [ENTRIES-1:0] rg_flt_clear,
    input wire rg_flt_ovf_clear,
    input wire t1_valid,
    input wire [`AKG_LINE_W-1:0] t1_line,
    output wire t2_hit,
    output wire [ENTRIES-1:0] tp_flt_valid,
    output wire [ENTRIES*`AKG_LINE_W-1:0] tp_flt_line,
    output wire tp_flt_ovf,
    output wire [`AKG_LINE_W-1:0] tp_flt_drop_line,
    output wire drop_valid,
    output wire [`AKG_ADDR_W-1:0] drop_addr
);

  localparam LINE_W = `AKG_LINE_W;

  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [LINE_W-1:0] line_reg[0:ENTRIES-1];
  reg ovf_reg;
  reg [LINE_W-1:0] drop_line_reg;
  reg t2_hit_reg;
  reg [ENTRIES-1:0] insert_sel;
  reg [ENTRIES-1:0] t1_equal;
  wire [ENTRIES-1:0] free;
  wire insert;
  wire ovf_kept;
  integer i;

  // Pick the lowest entry that is free after this cycle's clears
  assign free = ~valid_reg | rg_flt_clear;

  always @* begin
    insert_sel = {ENTRIES{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1)
    if (free[i]) insert_sel = {{(ENTRIES - 1) {1'b0}}, 1'b1} << i;
  end

  assign insert = wb_fail_valid && (|free);
  assign drop_valid = wb_fail_valid && !(|free);
  assign drop_addr = {wb_fail_line, 6'd0};

  // Clear, then insert
  always @* begin
    valid_next = valid_reg & ~rg_flt_clear;
    if (insert) valid_next = valid_next | insert_sel;
  end

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {ENTRIES{1'b0}};
    else valid_reg <= valid_next;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) line_reg[i] <= {LINE_W{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) if (insert && insert_sel[i]) line_reg[i] <= wb_fail_line;
    end
  end

  // Keep the first line dropped since the overflow flag was last clear
  assign ovf_kept = ovf_reg && !rg_flt_ovf_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      ovf_reg       <= 1'b0;
      drop_line_reg <= {LINE_W{1'b0}};
    end else if (drop_valid) begin
      ovf_reg <= 1'b1;
      if (!ovf_kept) drop_line_reg <= wb_fail_line;
    end else if (rg_flt_ovf_clear) begin
      ovf_reg       <= 1'b0;
      drop_line_reg <= {LINE_W{1'b0}};
    end
  end

  // Look the T1 line up, counting a line that enters the table this cycle
  // The write-back entry that held the line frees in the cycle of the insert,
  // so an op whose CAM lookup just missed it must find the line here.
  always @* begin
    for (i = 0; i < ENTRIES; i = i + 1) t1_equal[i] = valid_reg[i] && (line_reg[i] == t1_line);
  end

  always @(posedge clk) begin
    if (!rst_n) t2_hit_reg <= 1'b0;
    else t2_hit_reg <= t1_valid && ((|t1_equal) || (wb_fail_valid && (wb_fail_line == t1_line)));
  end

  assign t2_hit = t2_hit_reg;

  // Export the table
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_export
      assign tp_flt_line[e*LINE_W+:LINE_W] = line_reg[e];
    end
  endgenerate

  assign tp_flt_valid = valid_reg;
  assign tp_flt_ovf = ovf_reg;
  assign tp_flt_drop_line = drop_line_reg;

endmodule
