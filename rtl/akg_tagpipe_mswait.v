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
    input wire load_step,
    input wire [SET_W-1:0] rg_mt_set,
    input wire [WAYS-1:0] rg_mt_ways,
    input wire rg_mt_range,
    input wire [`AKG_LINE_W-1:0] rg_mt_lo,
    input wire [`AKG_LINE_W-1:0] rg_mt_hi,
    input wire alloc_valid,
    input wire [MSHR_W-1:0] alloc_idx,
    input wire [`AKG_LINE_W-1:0] alloc_line,
    input wire [WAY_W-1:0] alloc_way,
    input wire alloc_noalloc,
    input wire free_valid,
    input wire [MSHR_W-1:0] free_idx,
    output wire [MSHRS-1:0] wait_mask
);

  localparam LINE_W = `AKG_LINE_W;
  localparam TAG_W = LINE_W - SET_W;

  // Step operands, a copy of those in akg_tagpipe_sysop
  reg [SET_W-1:0] set_reg;
  reg [WAYS-1:0] ways_reg;
  reg range_reg;
  reg [TAG_W-1:0] lo_tag_reg;
  reg [TAG_W-1:0] hi_tag_reg;
  reg lo_set_ok_reg;
  reg hi_set_ok_reg;

  // Copy of the active MSHR entries
  reg [MSHRS-1:0] active_reg;
  reg [MSHRS-1:0] noalloc_reg;
  reg [LINE_W-1:0] line_reg[0:MSHRS-1];
  reg [WAY_W-1:0] way_reg[0:MSHRS-1];
  reg [MSHRS-1:0] alloc_prev_reg;
  reg [MSHRS-1:0] entry_cover_reg;
  reg [MSHRS-1:0] cover_reg;
  reg [MSHRS-1:0] cover_next;
  reg [MSHRS-1:0] alloc_sel;
  reg [MSHRS-1:0] free_sel;
  wire alloc_cover;
  integer i;

  // Compare two tags as a tree of bit pairs
  // Each node holds whether its upper part already decides the order, so the compare takes one
  // gate per level rather than a carry chain along the tag. The result is a > b, or a == b when
  // equal_ok is set.
  localparam CMP_LEVELS = $clog2(TAG_W);
  localparam CMP_W = 1 << CMP_LEVELS;

  function tag_above;
    input [TAG_W-1:0] a;
    input [TAG_W-1:0] b;
    input equal_ok;
    reg [CMP_W-1:0] greater;
    reg [CMP_W-1:0] equal;
    integer level;
    integer k;
    begin
      greater = {CMP_W{1'b0}};
      equal = {CMP_W{1'b1}};
      for (k = 0; k < TAG_W; k = k + 1) begin
        greater[k] = a[k] && !b[k];
        equal[k] = a[k] == b[k];
      end
      for (level = 0; level < CMP_LEVELS; level = level + 1) begin
        for (k = 0; k < (CMP_W >> (level + 1)); k = k + 1) begin
          greater[k] = greater[2*k+1] || (equal[2*k+1] && greater[2*k]);
          equal[k] = equal[2*k+1] && equal[2*k];
        end
      end
      tag_above = greater[0] || (equal[0] && equal_ok);
    end
  endfunction

  // Return whether a line, way and kind of entry are covered by the step
  function covered;
    input [LINE_W-1:0] line;
    input [WAY_W-1:0] way;
    input noalloc;
    input [SET_W-1:0] set;
    input [WAYS-1:0] ways;
    input range;
    input [TAG_W-1:0] lo_tag;
    input lo_set_ok;
    input [TAG_W-1:0] hi_tag;
    input hi_set_ok;
    begin
      covered = (line[SET_W-1:0] == set) && (range ?
          (tag_above(line[LINE_W-1:SET_W], lo_tag, lo_set_ok) &&
           tag_above(hi_tag, line[LINE_W-1:SET_W], hi_set_ok)) :
          (!noalloc && ways[way]));
    end
  endfunction

  // Load the step's operands as akg_tagpipe_sysop does
  always @(posedge clk) begin
    if (load_step) begin
      set_reg       <= rg_mt_set;
      ways_reg      <= rg_mt_ways;
      range_reg     <= rg_mt_range;
      lo_tag_reg    <= rg_mt_lo[LINE_W-1:SET_W];
      hi_tag_reg    <= rg_mt_hi[LINE_W-1:SET_W];
      lo_set_ok_reg <= rg_mt_set >= rg_mt_lo[SET_W-1:0];
      hi_set_ok_reg <= rg_mt_set <= rg_mt_hi[SET_W-1:0];
    end
  end

  // Decode this cycle's allocation and fill
  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      alloc_sel[i] = alloc_valid && (alloc_idx == i[MSHR_W-1:0]);
      free_sel[i]  = free_valid && (free_idx == i[MSHR_W-1:0]);
    end
  end

  // Track the entries
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= {MSHRS{1'b0}};
      alloc_prev_reg <= {MSHRS{1'b0}};
    end else begin
      active_reg     <= alloc_sel | (active_reg & ~free_sel);
      alloc_prev_reg <= alloc_sel;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (alloc_sel[i]) begin
        line_reg[i]    <= alloc_line;
        way_reg[i]     <= alloc_way;
        noalloc_reg[i] <= alloc_noalloc;
      end
    end
  end

  // Compare every entry with the step a cycle ahead
  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      entry_cover_reg[i] <= covered(line_reg[i], way_reg[i], noalloc_reg[i], set_reg, ways_reg,
                                    range_reg, lo_tag_reg, lo_set_ok_reg, hi_tag_reg, hi_set_ok_reg);
    end
  end

  // Update the cover with this cycle's allocation and fill
  // An entry allocated in the previous cycle keeps the cover it was given,
  // because its registered compare still saw the old line. The step's
  // operands change only at its grant, four cycles before it reports, which
  // leaves time for the registered compare to catch up.
  assign alloc_cover = covered(alloc_line, alloc_way, alloc_noalloc, set_reg, ways_reg, range_reg,
                               lo_tag_reg, lo_set_ok_reg, hi_tag_reg, hi_set_ok_reg);

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (alloc_sel[i]) cover_next[i] = alloc_cover;
      else if (free_sel[i]) cover_next[i] = 1'b0;
      else if (alloc_prev_reg[i]) cover_next[i] = cover_reg[i];
      else cover_next[i] = active_reg[i] && entry_cover_reg[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cover_reg <= {MSHRS{1'b0}};
    else cover_reg <= cover_next;
  end

  assign wait_mask = cover_reg;

endmodule
