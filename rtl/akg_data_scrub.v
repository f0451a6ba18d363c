// Patrol scrubber
`include "akg_defs.vh"

module akg_data_scrub #(
    parameter ROW_W = 15,
    parameter INTERVAL_W = `AKG_SCRUB_INTERVAL_W
) (
    input wire clk,
    input wire rst_n,

    input wire                  enable,
    input wire                  ctrl_enable,
    input wire [INTERVAL_W-1:0] ctrl_interval,

    input  wire             idle,
    input  wire             op_valid,
    output wire             sel,
    output wire             go,
    output wire [ROW_W-1:0] row,

    input  wire             land_valid,
    input  wire [ROW_W-1:0] land_row,
    output wire             written
);

  localparam [INTERVAL_W-1:0] INTERVAL_MIN = `AKG_SCRUB_INTERVAL_MIN;
  localparam [INTERVAL_W-1:0] ONE = {{(INTERVAL_W - 1) {1'b0}}, 1'b1};

  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] read_row_reg;
  reg [INTERVAL_W-1:0] gap_reg;
  reg gap_done_reg;
  reg [INTERVAL_W-1:0] gap_load_reg;
  reg on_reg;
  reg written_reg;
  reg advance_reg;

  // Register the control fields
  // Intervals below the floor are raised to it, because the next read must wait until this one
  // is decided at D3, so one row compare covers the writes that land in between.
  always @(posedge clk) begin
    if (!rst_n) begin
      on_reg <= 1'b1;
      gap_load_reg <= INTERVAL_MIN - ONE;
    end else begin
      on_reg <= ctrl_enable;
      gap_load_reg <= (ctrl_interval < INTERVAL_MIN) ? INTERVAL_MIN - ONE : ctrl_interval - ONE;
    end
  end

  // Pick idle cycles
  assign sel = enable && on_reg && gap_done_reg && idle;
  assign go  = sel && !op_valid;
  assign row = row_reg;

  // Advance the row a cycle after the read
  // The register keeps the late op valid off the row adder. The next read is three cycles away.
  always @(posedge clk) begin
    if (!rst_n) begin
      row_reg <= {ROW_W{1'b0}};
      advance_reg <= 1'b0;
    end else begin
      advance_reg <= go;
      if (advance_reg) row_reg <= row_reg + 1'b1;
    end
  end

  // Count the interval down from each read
  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg <= {INTERVAL_W{1'b0}};
      gap_done_reg <= 1'b1;
    end else if (go) begin
      gap_reg <= gap_load_reg;
      gap_done_reg <= 1'b0;
    end else if (!gap_done_reg) begin
      gap_reg <= gap_reg - ONE;
      gap_done_reg <= gap_reg == ONE;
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
