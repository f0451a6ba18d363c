// Patrol scrubber
module akg_data_scrub #(
    parameter ROW_W = 15
) (
    input wire clk,
    input wire rst_n,

    input  wire             enable,
    input  wire             idle,
    input  wire             op_valid,
    output wire             sel,
    output wire             go,
    output wire [ROW_W-1:0] row,

    input  wire             land_valid,
    input  wire [ROW_W-1:0] land_row,
    output wire             written
);

  localparam GAP = 3;
  localparam GAP_W = 2;

  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] read_row_reg;
  reg [GAP_W-1:0] gap_reg;
  reg written_reg;
  reg advance_reg;

  // Pick idle cycles
  // The next read waits until this one is decided at D3, so one row compare covers the writes
  // that land in between.
  assign sel = enable && (gap_reg == {GAP_W{1'b0}}) && idle;
  assign go  = sel && !op_valid;
  assign row = row_reg;

  // Advance the row a cycle after the read
  // The register keeps the late op valid off the row adder. The next read is three cycles away.
  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg <= {ROW_W{1'b0}};
      gap_reg <= {GAP_W{1'b0}};
      advance_reg <= 1'b0;
    end else begin
      advance_reg <= go;
      if (advance_reg) row_reg <= row_reg + 1'b1;
      if (go) gap_reg <= GAP[GAP_W-1:0];
      else if (gap_reg != {GAP_W{1'b0}}) gap_reg <= gap_reg - 1'b1;
    end
  end

  // Note writes after the read
  always @(posedge clk) begin
    if (go) begin
      read_row_reg <= row_reg;
      written_reg  <= 1'b0;
    end else if (land_valid && (land_row == read_row_reg)) begin
      written_reg <= 1'b1;
    end
  end

  assign written = written_reg;

endmodule
