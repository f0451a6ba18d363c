// Tag pipeline maintenance steps and retires
`include "akg_defs.vh"

module akg_tagpipe_sysop #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter TAG_W = `AKG_LINE_W - SET_W,
    parameter ENTRY_W = TAG_W + 2
) (
    input wire clk,
    input wire rst_n,
    input wire grant_step,
    input wire grant_retire,
    input wire [1:0] rg_mt_op,
    input wire [SET_W-1:0] rg_mt_set,
    input wire [WAYS-1:0] rg_mt_ways,
    input wire rg_mt_range,
    input wire [`AKG_LINE_W-1:0] rg_mt_lo,
    input wire [`AKG_LINE_W-1:0] rg_mt_hi,
    input wire [WAY_W-1:0] dt_rt_way,
    input wire [TAG_W-1:0] dt_rt_tag,
    input wire dt_rt_any,
    input wire rg_mt_valid,
    input wire dt_rt_valid,
    input wire t3_valid,
    input wire [WAYS*ENTRY_W-1:0] t3_copy0,
    input wire [WAYS*ENTRY_W-1:0] t3_copy1,
    input wire [WAYS-1:0] t3_copy0_taken,
    input wire [WAYS-1:0] t3_way_valid,
    input wire [WAYS-1:0] t3_way_dirty,
    input wire [WAYS-1:0] t3_rsv,
    input wire t3_fill_hazard,
    input wire [WAYS*TAG_W-1:0] t4_way_tag,
    input wire wb_free_valid,
    output wire step_busy,
    output wire t4_valid,
    output wire t4_may_write,
    output wire t4_may_wback,
    output wire tag_write,
    output wire [WAY_W-1:0] tag_way,
    output wire [ENTRY_W-1:0] tag_entry,
    output wire wback,
    output wire [TAG_W-1:0] wback_tag,
    output wire tp_mt_done_valid,
    output wire tp_mt_done_acted,
    output wire tp_mt_done_wback,
    output wire tp_mt_done_more,
    output wire tp_mt_done_wait_wb,
    output wire [WAY_W-1:0] tp_mt_done_way,
    output wire tp_rt_done_valid,
    output wire tp_rt_done_retry,
    output wire tp_rt_done_acted,
    output wire tp_rt_done_wb,
    output wire retire_claim
);

  localparam LINE_W = `AKG_LINE_W;
  localparam [1:0] OP_CLEAN = 2'd1;
  localparam [1:0] OP_INVAL = 2'd2;

  // Ops in flight and their operands
  reg [1:0] step_pipe_reg;
  reg step_busy_reg;
  reg [2:0] retire_pipe_reg;
  wire retire_busy;
  wire t3_retire;
  reg [1:0] mt_op_reg;
  reg [WAYS-1:0] mt_ways_reg;
  reg mt_range_reg;
  reg [TAG_W-1:0] mt_lo_tag_reg;
  reg [TAG_W-1:0] mt_hi_tag_reg;
  reg mt_lo_set_ok_reg;
  reg mt_hi_set_ok_reg;
  reg [WAY_W-1:0] rt_way_reg;
  reg [TAG_W-1:0] rt_tag_reg;
  reg rt_any_reg;

  // T3 qualification
  reg [WAYS-1:0] t3_in_range;
  wire [WAYS-1:0] t3_qual;
  wire t3_rt_ok;
  wire t3_rt_tag_equal;

  // T4 plan
  reg t4_valid_reg;
  reg t4_retire;
  reg [WAYS-1:0] t4_qual;
  reg t4_hazard;
  reg t4_rt_ok;
  reg t4_rt_dirty;
  reg t4_clean;
  reg [WAY_W-1:0] t4_rt_way;
  reg [WAYS-1:0] t4_rt_sel;
  wire [WAYS-1:0] pick;
  reg [WAY_W-1:0] pick_way;
  wire pick_any;
  wire step_needs_wb;
  wire step_wait_wb;
  wire step_acts;
  wire rt_needs_wb;
  wire rt_retry;
  wire rt_acts;
  reg [TAG_W-1:0] pick_tag;
  reg retire_claim_reg;
  integer w;

  // Track the steps and retires in T1 to T4
  always @(posedge clk) begin
    if (!rst_n) begin
      step_pipe_reg   <= 2'b00;
      retire_pipe_reg <= 3'b000;
    end else begin
      step_pipe_reg   <= {step_pipe_reg[0], grant_step};
      retire_pipe_reg <= {retire_pipe_reg[1:0], grant_retire};
    end
  end

  // Register the step busy flag
  // It enables every operand register of a step, so it is formed a cycle
  // ahead from the same terms rather than from the T4 valid.
  always @(posedge clk) begin
    if (!rst_n) step_busy_reg <= 1'b0;
    else step_busy_reg <= grant_step || (|step_pipe_reg) || (t3_valid && !t3_retire);
  end

  assign step_busy = step_busy_reg;
  assign retire_busy = (|retire_pipe_reg) || t4_retire;
  assign t3_retire = retire_pipe_reg[2];

  // Load the operands of a waiting op while none of its kind is in flight
  // The grant is late in T0 and fans out widely, so it does not gate these
  // loads. An offer is held until its grant, and the last load before the
  // grant is the one that counts.
  always @(posedge clk) begin
    if (rg_mt_valid && !step_busy) begin
      mt_op_reg        <= rg_mt_op;
      mt_ways_reg      <= rg_mt_ways;
      mt_range_reg     <= rg_mt_range;
      mt_lo_tag_reg    <= rg_mt_lo[LINE_W-1:SET_W];
      mt_hi_tag_reg    <= rg_mt_hi[LINE_W-1:SET_W];
      mt_lo_set_ok_reg <= rg_mt_set >= rg_mt_lo[SET_W-1:0];
      mt_hi_set_ok_reg <= rg_mt_set <= rg_mt_hi[SET_W-1:0];
    end
    if (dt_rt_valid && !retire_busy) begin
      rt_way_reg <= dt_rt_way;
      rt_tag_reg <= dt_rt_tag;
      rt_any_reg <= dt_rt_any;
    end
  end


  // Compare every way's line with the range
  // The set part of each compare is settled at the grant, so only tags are
  // compared here. Both corrected copies are compared and the copy is chosen
  // last, which keeps these compares off the selected entries that the front
  // op's hit decision waits for.
  function in_range;
    input [TAG_W-1:0] tag;
    input [TAG_W-1:0] lo_tag;
    input lo_set_ok;
    input [TAG_W-1:0] hi_tag;
    input hi_set_ok;
    begin
      in_range = ((tag > lo_tag) || ((tag == lo_tag) && lo_set_ok)) &&
          ((tag < hi_tag) || ((tag == hi_tag) && hi_set_ok));
    end
  endfunction

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      t3_in_range[w] = t3_copy0_taken[w] ?
          in_range(t3_copy0[w*ENTRY_W+:TAG_W], mt_lo_tag_reg, mt_lo_set_ok_reg,
                   mt_hi_tag_reg, mt_hi_set_ok_reg) :
          in_range(t3_copy1[w*ENTRY_W+:TAG_W], mt_lo_tag_reg, mt_lo_set_ok_reg,
                   mt_hi_tag_reg, mt_hi_set_ok_reg);
    end
  end

  // Qualify the ways a step may act on
  assign t3_qual = t3_way_valid & ~t3_rsv & mt_ways_reg & (mt_range_reg ? t3_in_range : {WAYS{1'b1}}) &
      ((mt_op_reg == OP_CLEAN) ? t3_way_dirty : {WAYS{1'b1}});

  // Check the retire's way and tag
  assign t3_rt_tag_equal = t3_copy0_taken[rt_way_reg] ?
      (t3_copy0[rt_way_reg*ENTRY_W+:TAG_W] == rt_tag_reg) :
      (t3_copy1[rt_way_reg*ENTRY_W+:TAG_W] == rt_tag_reg);
  assign t3_rt_ok = t3_way_valid[rt_way_reg] && !t3_rsv[rt_way_reg] && (rt_any_reg || t3_rt_tag_equal);

  // Register the T4 plan
  always @(posedge clk) begin
    if (!rst_n) begin
      t4_valid_reg <= 1'b0;
      t4_retire    <= 1'b0;
      t4_qual      <= {WAYS{1'b0}};
      t4_hazard    <= 1'b0;
      t4_rt_ok     <= 1'b0;
    end else begin
      t4_valid_reg <= t3_valid;
      t4_retire    <= t3_valid && t3_retire;
      t4_qual      <= (t3_valid && !t3_retire) ? t3_qual : {WAYS{1'b0}};
      t4_hazard    <= t3_valid && !t3_retire && t3_fill_hazard;
      t4_rt_ok     <= t3_valid && t3_retire && t3_rt_ok;
    end
  end

  always @(posedge clk) begin
    t4_rt_dirty <= t3_way_dirty[rt_way_reg];
  end

  // Register the way fields of either kind, zero for the other
  // A step qualifies no way at T4 when a retire is there, so its pick is zero, and the retire's
  // way is zero for a step. The outputs then OR the two without a mux on the retire flag, whose
  // fan-out is high.
  always @(posedge clk) begin
    if (!rst_n) begin
      t4_clean  <= 1'b0;
      t4_rt_way <= {WAY_W{1'b0}};
      t4_rt_sel <= {WAYS{1'b0}};
    end else begin
      t4_clean  <= t3_valid && !t3_retire && (mt_op_reg == OP_CLEAN);
      t4_rt_way <= (t3_valid && t3_retire) ? rt_way_reg : {WAY_W{1'b0}};
      t4_rt_sel <= {{(WAYS - 1) {1'b0}}, t3_valid && t3_retire} << rt_way_reg;
    end
  end

  assign t4_valid = t4_valid_reg;

  // Summarize each group of four ways at T3
  // A group's flag and the dirty bit of its lowest qualifying way are registered, so the step's
  // write-back need at T4 waits for one small priority select. Found from the T4 qualification,
  // it reached the data unit's D0 logic, the tag RAM address and the engine's registers too late.
  // A full pick at T3 did not fit behind the range compares either.
  localparam integer GROUP_COUNT = WAYS / 4;

  reg [GROUP_COUNT-1:0] t3_group_any;
  reg [GROUP_COUNT-1:0] t3_group_wb;
  reg [2*GROUP_COUNT-1:0] t3_group_low;
  reg [3:0] group_qual;
  reg [3:0] group_dirty;
  integer g;

  always @* begin
    for (g = 0; g < GROUP_COUNT; g = g + 1) begin
      group_qual = t3_qual[4*g+:4];
      group_dirty = t3_way_dirty[4*g+:4];
      t3_group_any[g] = |group_qual;
      t3_group_wb[g] = group_qual[0] ? group_dirty[0] : group_qual[1] ? group_dirty[1] :
          group_qual[2] ? group_dirty[2] : group_qual[3] && group_dirty[3];
      t3_group_low[2*g+:2] = group_qual[0] ? 2'd0 : group_qual[1] ? 2'd1 :
          group_qual[2] ? 2'd2 : 2'd3;
    end
  end

  // Register the group summaries
  // They have no reset, because they count only beside the step flag.
  reg t4_step;
  reg [GROUP_COUNT-1:0] t4_group_any;
  reg [GROUP_COUNT-1:0] t4_group_wb;
  reg [2*GROUP_COUNT-1:0] t4_group_low;

  always @(posedge clk) begin
    if (!rst_n) t4_step <= 1'b0;
    else t4_step <= t3_valid && !t3_retire;
  end

  always @(posedge clk) begin
    t4_group_any <= t3_group_any;
    t4_group_low <= t3_group_low;
    t4_group_wb  <= t3_group_wb & {GROUP_COUNT{mt_op_reg != OP_INVAL}};
  end

  // Take the write-back need and the way index of the lowest group that qualifies
  reg step_group_wb;
  reg [WAY_W-1:0] pick_index;

  always @* begin
    step_group_wb = 1'b0;
    pick_index = {WAY_W{1'b0}};
    for (g = GROUP_COUNT - 1; g >= 0; g = g - 1) begin
      if (t4_step && t4_group_any[g]) begin
        step_group_wb = t4_group_wb[g];
        pick_index = {g[WAY_W-3:0], t4_group_low[2*g+:2]};
      end
    end
  end

  // Mark the lowest qualifying way
  // Each way looks at an OR of the qualifying ways below it, so the pick waits for one OR tree
  // and a gate or two, rather than for a chain of muxes.
  localparam [WAYS-1:0] WAY_ONE = {{(WAYS - 1) {1'b0}}, 1'b1};

  reg [WAYS-1:0] lower_any;
  reg [WAYS-1:0] pick_one;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      lower_any[w] = |(t4_qual & ((WAY_ONE << w) - WAY_ONE));
      pick_one[w]  = t4_qual[w] && !lower_any[w];
    end
  end

  // Carry the tag of the lowest qualifying way through a tree of pairs
  // A node takes its upper half's tag only when the lower half has no qualifying way, so the tag
  // arrives after one mux per level rather than after the index and a full select.
  function [TAG_W-1:0] lowest_tag;
    input [WAYS-1:0] qual;
    input [WAYS*TAG_W-1:0] tags;
    reg [WAYS-1:0] any;
    reg [WAYS*TAG_W-1:0] node_tag;
    integer level;
    integer k;
    begin
      any = qual;
      node_tag = tags;
      for (level = 0; level < WAY_W; level = level + 1) begin
        for (k = 0; k < (WAYS >> (level + 1)); k = k + 1) begin
          node_tag[k*TAG_W+:TAG_W] = any[2*k] ? node_tag[2*k*TAG_W+:TAG_W] :
              node_tag[(2*k+1)*TAG_W+:TAG_W];
          any[k] = any[2*k] | any[2*k+1];
        end
      end
      lowest_tag = any[0] ? node_tag[TAG_W-1:0] : {TAG_W{1'b0}};
    end
  endfunction

  // Pick the lowest qualifying way of a step
  wire [TAG_W-1:0] step_tag = lowest_tag(t4_qual, t4_way_tag);

  assign pick_any = t4_step && (|t4_group_any);
  assign pick = pick_one;

  reg [TAG_W-1:0] retire_tag;

  always @* begin
    pick_way = pick_index;
    pick_tag = step_tag;
    retire_tag = {TAG_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (t4_rt_sel[w]) retire_tag = retire_tag | t4_way_tag[w*TAG_W+:TAG_W];
    end
  end

  // Decide the step
  // A fill that committed in this set while the step was in T1 to T3 may have
  // put a covered line into a way the step saw reserved, so the step does
  // nothing and asks to be issued again.
  assign step_needs_wb = t4_step && step_group_wb;
  assign step_wait_wb = t4_hazard || (pick_any && step_needs_wb && !wb_free_valid);
  assign step_acts = pick_any && !step_wait_wb;

  // Decide the retire
  // A dirty line is always written back. akg_data drops the write-back or narrows its strobes
  // when the eviction reaches D2, where every older write to the line has been decided.
  assign rt_needs_wb = t4_rt_dirty;
  assign rt_retry = t4_rt_ok && rt_needs_wb && !wb_free_valid;
  assign rt_acts = t4_rt_ok && !rt_retry;

  // Plan the tag write and the write-back
  // Every system op at T4 is taken to write a tag, which keeps T0 empty in
  // that cycle. Whether it writes is known only late in T3.
  assign t4_may_write = t4_valid_reg;
  assign t4_may_wback = (pick_any && step_needs_wb) || (t4_rt_ok && t4_rt_dirty);
  assign tag_write = step_acts || rt_acts;
  assign tag_way = t4_rt_way | pick_way;
  assign tag_entry = t4_clean ? {1'b0, 1'b1, pick_tag} : {ENTRY_W{1'b0}};
  assign wback = (step_acts && step_needs_wb) || (rt_acts && rt_needs_wb);
  assign wback_tag = pick_tag | retire_tag;

  // Report the step and the retire
  assign tp_mt_done_valid = t4_valid_reg && !t4_retire;
  assign tp_mt_done_acted = tp_mt_done_valid && step_acts;
  assign tp_mt_done_wback = tp_mt_done_valid && step_acts && step_needs_wb;
  assign tp_mt_done_more = tp_mt_done_valid && |(t4_qual & ~pick);
  assign tp_mt_done_wait_wb = tp_mt_done_valid && step_wait_wb;
  assign tp_mt_done_way = pick_way;
  assign tp_rt_done_valid = t4_retire;
  assign tp_rt_done_retry = t4_retire && rt_retry;
  assign tp_rt_done_acted = rt_acts;
  assign tp_rt_done_wb = rt_acts && rt_needs_wb;

  // Claim the next free write-back entry for a retire that retried
  // The claim lasts until that retire next reaches T4, so a stream of front
  // evictions cannot take every entry that frees before it.
  always @(posedge clk) begin
    if (!rst_n) retire_claim_reg <= 1'b0;
    else if (t4_retire) retire_claim_reg <= rt_retry;
  end

  assign retire_claim = retire_claim_reg;

endmodule
