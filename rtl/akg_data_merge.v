// Data write merge
`include "akg_defs.vh"

module akg_data_merge #(
    parameter ROW_W = 15,
    parameter TAG_W = 23,
    parameter WQ_W  = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                      d2_write,
    input wire                      d2_scrub,
    input wire                      d2_fail,
    input wire [          WQ_W-1:0] d2_land_idx,
    input wire [         ROW_W-1:0] d2_row,
    input wire [         TAG_W-1:0] d2_tag,
    input wire [               1:0] rewrite_halves,
    input wire [`AKG_LINE_BITS-1:0] corr_line,
    input wire [`AKG_LINE_BITS-1:0] wdb_data,
    input wire [              63:0] wdb_strb,

    output wire             merge_valid,
    output wire             merge_rewrite,
    output wire             merge_cancel,
    output wire             merge_scrub,
    output wire [ WQ_W-1:0] merge_idx,
    output wire [ROW_W-1:0] merge_row,
    output wire [TAG_W-1:0] merge_tag,
    output wire [      1:0] merge_halves,
    output wire [    575:0] merge_code
);

  localparam LINE_BYTES = `AKG_LINE_BITS / 8;

  reg valid_reg;
  reg rewrite_reg;
  reg cancel_reg;
  reg scrub_reg;
  reg [WQ_W-1:0] idx_reg;
  reg [ROW_W-1:0] row_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [1:0] halves_reg;
  reg [`AKG_LINE_BITS-1:0] data_reg;
  reg [`AKG_LINE_BITS-1:0] merged;
  integer b;

  // Apply the strobed bytes
  always @* begin
    for (b = 0; b < LINE_BYTES; b = b + 1) begin
      merged[b*8+:8] = (d2_write && wdb_strb[b]) ? wdb_data[b*8+:8] : corr_line[b*8+:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= 1'b0;
    else valid_reg <= d2_write || (rewrite_halves != 2'b00);
  end

  always @(posedge clk) begin
    rewrite_reg <= !d2_write;
    cancel_reg <= d2_fail;
    scrub_reg <= d2_scrub;
    idx_reg <= d2_land_idx;
    row_reg <= d2_row;
    tag_reg <= d2_tag;
    halves_reg <= rewrite_halves;
    data_reg <= merged;
  end

  // Encode the merged row
  akg_data_row_enc u_enc_low (
      .data(data_reg[255:0]),
      .row (merge_code[287:0])
  );

  akg_data_row_enc u_enc_high (
      .data(data_reg[511:256]),
      .row (merge_code[575:288])
  );

  assign merge_valid = valid_reg;
  assign merge_rewrite = rewrite_reg;
  assign merge_cancel = cancel_reg;
  assign merge_scrub = scrub_reg;
  assign merge_idx = idx_reg;
  assign merge_row = row_reg;
  assign merge_tag = tag_reg;
  assign merge_halves = halves_reg;

endmodule
