// MSHR entries a maintenance step waits for
`include "akg_defs.vh"

module akg_tagpipe_mswait #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,
    input wire alloc_valid,
    input wire [MSHR_W-1:0] alloc_idx,
    input wire [`AKG_LINE_W-1:0] alloc_line,
    input wire [WAY_W-1:0] alloc_way,
    input wire alloc_noalloc,
    input wire free_valid,
    input wire [MSHR_W-1:0] free_idx,
    input wire [SET_W-1:0] step_set,
    input wire [WAYS-1:0] step_ways,
    input wire step_range,
    input wire [`AKG_LINE_W-1:0] step_lo,
    input wire [`AKG_LINE_W-1:0] step_hi,
    output wire [MSHRS-1:0] wait_mask
);

  localparam LINE_W = `AKG_LINE_W;

  // Copy of the active MSHR entries, kept from the allocations and fills
  reg [MSHRS-1:0] active_reg;
  reg [MSHRS-1:0] noalloc_reg;
  reg [LINE_W-1:0] line_reg[0:MSHRS-1];
  reg [WAY_W-1:0] way_reg[0:MSHRS-1];
  reg [MSHRS-1:0] cover_reg;
  reg [MSHRS-1:0] cover_next;
  wire alloc_cover;
  integer i;

  // Return whether an entry is covered by a step
  function covered;
    input [LINE_W-1:0] line;
    input [WAY_W-1:0] way;
    input noalloc;
    input [SET_W-1:0] set;
    input [WAYS-1:0] ways;
    input range;
    input [LINE_W-1:0] lo;
    input [LINE_W-1:0] hi;
    begin
      covered = (line[SET_W-1:0] == set) &&
          (range ? ((line >= lo) && (line <= hi)) : (!noalloc && ways[way]));
    end
  endfunction

  // Track the entries
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {MSHRS{1'b0}};
    end else begin
      for (i = 0; i < MSHRS; i = i + 1) begin
        if (alloc_valid && (alloc_idx == i[MSHR_W-1:0])) active_reg[i] <= 1'b1;
        else if (free_valid && (free_idx == i[MSHR_W-1:0])) active_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (alloc_valid && (alloc_idx == i[MSHR_W-1:0])) begin
        line_reg[i]    <= alloc_line;
        way_reg[i]     <= alloc_way;
        noalloc_reg[i] <= alloc_noalloc;
      end
    end
  end

  // Recompute the cover from the copy and add this cycle's allocation and fill
  // The step's operands change only at its grant, three cycles before its
  // commit, so the mask is current when the step reports.
  assign alloc_cover = covered(
      alloc_line, alloc_way, alloc_noalloc, step_set, step_ways, step_range, step_lo, step_hi
  );

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      cover_next[i] = active_reg[i] && covered(
          line_reg[i], way_reg[i], noalloc_reg[i], step_set, step_ways, step_range, step_lo, step_hi
      );
      if (free_valid && (free_idx == i[MSHR_W-1:0])) cover_next[i] = 1'b0;
      if (alloc_valid && (alloc_idx == i[MSHR_W-1:0])) cover_next[i] = alloc_cover;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cover_reg <= {MSHRS{1'b0}};
    else cover_reg <= cover_next;
  end

  assign wait_mask = cover_reg;

endmodule
