// Maintenance engine
`include "akg_defs.vh"

module akg_maint #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter PARTS  = 4,
    parameter GROUPS = WAYS / 4,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire start,
    input wire [1:0] start_op,
    input wire [1:0] start_scope,
    input wire [`AKG_PART_W-1:0] start_part,
    input wire [`AKG_LINE_W-1:0] start_base,
    input wire [31:0] start_lines,
    input wire [SET_W-1:0] start_set,
    input wire [WAY_W-1:0] start_way,
    input wire [PARTS*GROUPS-1:0] rg_gmask,
    output wire busy,
    output wire done,
    output wire maint_wback,
    output wire [`AKG_PART_W-1:0] maint_part,
    output wire rg_mt_valid,
    output wire [1:0] rg_mt_op,
    output wire [SET_W-1:0] rg_mt_set,
    output wire [WAYS-1:0] rg_mt_ways,
    output wire rg_mt_range,
    output wire [`AKG_LINE_W-1:0] rg_mt_lo,
    output wire [`AKG_LINE_W-1:0] rg_mt_hi,
    output wire rg_mt_wb_claim,
    input wire tp_mt_ready,
    input wire tp_mt_done_valid,
    input wire tp_mt_done_acted,
    input wire tp_mt_done_wback,
    input wire tp_mt_done_more,
    input wire tp_mt_done_wait_wb,
    input wire [WAY_W-1:0] tp_mt_done_way,
    input wire [MSHRS-1:0] tp_mt_done_ms,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire [WBUFS-1:0] wb_busy,
    input wire [WBUFS-1:0] wb_free_pulse
);

  // Command encodings
  localparam [1:0] OP_NONE = 2'd0;
  localparam [1:0] SCOPE_RANGE = 2'd0;
  localparam [1:0] SCOPE_SETWAY = 2'd1;
  localparam [1:0] SCOPE_PART = 2'd2;

  // Engine states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PREP = 3'd1;
  localparam [2:0] ST_PLAN = 3'd2;
  localparam [2:0] ST_ISSUE = 3'd3;
  localparam [2:0] ST_FLIGHT = 3'd4;
  localparam [2:0] ST_WAIT_MSHR = 3'd5;
  localparam [2:0] ST_SNAP = 3'd6;
  localparam [2:0] ST_DRAIN = 3'd7;

  localparam [SET_W:0] SET_COUNT = SETS[SET_W:0];
  localparam [SET_W-1:0] LAST_SET = SET_COUNT[SET_W-1:0] - 1'b1;
  localparam [`AKG_LINE_W-1:0] LAST_LINE = {`AKG_LINE_W{1'b1}};
  localparam [32:0] SETS_WIDE = {1'b0, SETS[31:0]};
  localparam integer LOW_W = `AKG_LINE_W / 2;
  localparam integer HIGH_W = `AKG_LINE_W - LOW_W;

  reg [2:0] state_reg;
  reg [1:0] op_reg;
  reg [1:0] scope_reg;
  reg [`AKG_PART_W-1:0] part_reg;
  reg line_mode_reg;
  reg empty_reg;
  reg [`AKG_LINE_W-1:0] line_reg;
  reg [LOW_W:0] low_sum_reg;
  reg [`AKG_LINE_W:0] high_sum_reg;
  reg [31:0] span_reg;
  reg span_borrow_reg;
  reg [SET_W-1:0] left_reg;
  reg [SET_W-1:0] set_reg;
  reg [WAY_W-1:0] way_reg;
  reg [GROUPS-1:0] groups_reg;
  reg [WAYS-1:0] command_ways_reg;
  reg [WAYS-1:0] ways_reg;
  reg waited_reg;
  reg claim_reg;
  reg [MSHRS-1:0] mshr_wait_reg;
  reg [WBUFS-1:0] wbuf_wait_reg;
  reg [WBUFS-1:0] wbuf_freed_reg;
  reg done_reg;

  // Pick the group mask of the command's partition
  reg [GROUPS-1:0] start_groups;
  integer w;

  always @* begin
    start_groups = {GROUPS{1'b0}};
    for (w = 0; w < PARTS; w = w + 1)
    if (start_part == w[`AKG_PART_W-1:0]) start_groups = rg_gmask[w*GROUPS+:GROUPS];
  end

  // Pick the ways a command may act on
  reg [WAYS-1:0] command_ways;

  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      case (scope_reg)
        SCOPE_SETWAY: command_ways[w] = way_reg == w[WAY_W-1:0];
        SCOPE_PART: command_ways[w] = groups_reg[w/4];
        default: command_ways[w] = 1'b1;
      endcase
    end
  end

  // Decide what follows a step
  wire step_done = state_reg == ST_FLIGHT && tp_mt_done_valid;
  wire reissue = tp_mt_done_wait_wb || (tp_mt_done_acted && tp_mt_done_more);
  wire first_wait = !waited_reg && |tp_mt_done_ms;
  wire range_by_line = scope_reg == SCOPE_RANGE && line_mode_reg;
  wire last_step = scope_reg == SCOPE_SETWAY ||
      (range_by_line ? left_reg == 1 || line_reg == LAST_LINE : set_reg == LAST_SET);

  wire [MSHRS-1:0] mshr_freed = tp_fill_cmt_valid ? {{(MSHRS - 1) {1'b0}}, 1'b1} << tp_fill_cmt_idx :
      {MSHRS{1'b0}};
  wire [MSHRS-1:0] mshr_left = mshr_wait_reg & ~mshr_freed;

  // Watch the busy entries at the snapshot and the recorded ones after it
  // The free pulses come late from the write-back buffer's B decode, so they are registered and
  // applied a cycle late. The snapshot takes the busy flags alone, since a pulse of the cycle
  // before it may belong to an entry that was taken again for the last step's eviction. A command
  // therefore ends one cycle after the last watched entry frees.
  wire [WBUFS-1:0] wbuf_left = state_reg == ST_SNAP ? wb_busy : wbuf_wait_reg & ~wbuf_freed_reg;
  wire wbuf_clear = wbuf_left == {WBUFS{1'b0}};
  wire advance = step_done && !reissue && !first_wait && !last_step;

  // Walk the steps
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      waited_reg <= 1'b0;
      claim_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: if (start) state_reg <= ST_PREP;

        ST_PREP: if (init_done) state_reg <= ST_PLAN;

        ST_PLAN: begin
          waited_reg <= 1'b0;
          if (empty_reg) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end else begin
            state_reg <= ST_ISSUE;
          end
        end

        ST_ISSUE: if (tp_mt_ready) state_reg <= ST_FLIGHT;

        ST_FLIGHT:
        if (tp_mt_done_valid) begin
          claim_reg <= tp_mt_done_wait_wb;
          if (reissue) begin
            state_reg <= ST_ISSUE;
          end else if (first_wait) begin
            waited_reg <= 1'b1;
            state_reg  <= ST_WAIT_MSHR;
          end else if (last_step) begin
            state_reg <= ST_SNAP;
          end else begin
            waited_reg <= 1'b0;
            state_reg  <= ST_ISSUE;
          end
        end

        ST_WAIT_MSHR: if (mshr_left == {MSHRS{1'b0}}) state_reg <= ST_ISSUE;

        ST_SNAP, ST_DRAIN: begin
          state_reg <= wbuf_clear ? ST_IDLE : ST_DRAIN;
          done_reg  <= wbuf_clear;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Step the line in two halves, the upper one taking a carry found by an all-ones test
  wire [LOW_W-1:0] line_low_next = line_reg[LOW_W-1:0] + 1'b1;
  wire [HIGH_W-1:0] line_high_next = line_reg[`AKG_LINE_W-1:LOW_W] +
      {{(HIGH_W - 1) {1'b0}}, &line_reg[LOW_W-1:0]};

  // Take the command, then step through its lines or sets
  // The span is one less than the line count. Its lower half is decremented at the start and
  // the upper half takes the borrow in the first cycle of ST_PREP, because a 32-bit borrow
  // chain from the register file does not fit in one cycle. ST_PREP uses only the lower half.
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg <= OP_NONE;
      scope_reg <= SCOPE_RANGE;
      part_reg <= {`AKG_PART_W{1'b0}};
      line_reg <= {`AKG_LINE_W{1'b0}};
      span_reg <= 32'd0;
      span_borrow_reg <= 1'b0;
      left_reg <= {SET_W{1'b0}};
      line_mode_reg <= 1'b0;
      empty_reg <= 1'b1;
      set_reg <= {SET_W{1'b0}};
      way_reg <= {WAY_W{1'b0}};
      groups_reg <= {GROUPS{1'b0}};
    end else if (state_reg == ST_IDLE && start) begin
      op_reg <= start_op;
      scope_reg <= start_scope;
      part_reg <= start_part;
      line_reg <= start_base;
      span_reg[LOW_W-1:0] <= start_lines[LOW_W-1:0] - 1'b1;
      span_reg[31:LOW_W] <= start_lines[31:LOW_W];
      span_borrow_reg <= start_lines[LOW_W-1:0] == {LOW_W{1'b0}};
      left_reg <= start_lines[SET_W-1:0];
      line_mode_reg <= {1'b0, start_lines} < SETS_WIDE;
      empty_reg <= start_op == OP_NONE || (start_scope == SCOPE_RANGE && start_lines == 32'd0);
      set_reg <= start_scope == SCOPE_SETWAY ? start_set : {SET_W{1'b0}};
      way_reg <= start_way;
      groups_reg <= start_groups;
    end else if (state_reg == ST_PREP && span_borrow_reg) begin
      span_reg[31:LOW_W] <= span_reg[31:LOW_W] - 1'b1;
      span_borrow_reg <= 1'b0;
    end else if (advance) begin
      line_reg <= range_by_line ? {line_high_next, line_low_next} : line_reg;
      left_reg <= left_reg - 1'b1;
      set_reg  <= range_by_line ? set_reg : set_reg + 1'b1;
    end
  end

  // Add the range end in two halves, then fix the ways once initialization is over
  always @(posedge clk) begin
    if (!rst_n) begin
      low_sum_reg <= {(LOW_W + 1) {1'b0}};
      high_sum_reg <= {(`AKG_LINE_W + 1) {1'b0}};
      command_ways_reg <= {WAYS{1'b0}};
    end else if (state_reg == ST_PREP) begin
      low_sum_reg <= {1'b0, line_reg[LOW_W-1:0]} + {1'b0, span_reg[LOW_W-1:0]};
    end else if (state_reg == ST_PLAN) begin
      high_sum_reg[`AKG_LINE_W:LOW_W] <= {1'b0, line_reg[`AKG_LINE_W-1:LOW_W]} +
          {{(HIGH_W - 31 + LOW_W) {1'b0}}, span_reg[31:LOW_W]} + {{HIGH_W{1'b0}}, low_sum_reg[LOW_W]};
      high_sum_reg[LOW_W-1:0] <= low_sum_reg[LOW_W-1:0];
      command_ways_reg <= command_ways;
    end
  end

  // Drop the way a step acted on from its later issues, so writes that dirty a cleaned way
  // again cannot keep a step going
  wire [WAYS-1:0] acted_way = tp_mt_done_acted ?
      {{(WAYS - 1) {1'b0}}, 1'b1} << tp_mt_done_way : {WAYS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) ways_reg <= {WAYS{1'b0}};
    else if (state_reg == ST_PLAN) ways_reg <= command_ways;
    else if (advance) ways_reg <= command_ways_reg;
    else if (step_done) ways_reg <= ways_reg & ~acted_way;
  end

  // Record the MSHRs at the first wait and the write-back entries at the end
  // An entry whose fill commits in the result cycle is dropped at once, since it will not free
  // again for this step. Write-back bits fall on the entry's free pulse rather than its busy
  // bit, because an entry freed and taken again in one cycle never shows busy low.
  always @(posedge clk) begin
    if (step_done) mshr_wait_reg <= tp_mt_done_ms & ~mshr_freed;
    else if (state_reg == ST_WAIT_MSHR) mshr_wait_reg <= mshr_left;
  end

  always @(posedge clk) begin
    if (!rst_n) wbuf_freed_reg <= {WBUFS{1'b0}};
    else wbuf_freed_reg <= wb_free_pulse;
  end

  always @(posedge clk) begin
    if (state_reg == ST_SNAP || state_reg == ST_DRAIN) wbuf_wait_reg <= wbuf_left;
  end

  wire [`AKG_LINE_W-1:0] range_high = high_sum_reg[`AKG_LINE_W] ? LAST_LINE :
      high_sum_reg[`AKG_LINE_W-1:0];

  assign busy = state_reg != ST_IDLE || done_reg;
  assign done = done_reg;
  assign maint_wback = step_done && tp_mt_done_wback;
  assign maint_part = part_reg;

  assign rg_mt_valid = state_reg == ST_ISSUE;
  assign rg_mt_op = op_reg;
  assign rg_mt_set = range_by_line ? line_reg[SET_W-1:0] : set_reg;
  assign rg_mt_ways = ways_reg;
  assign rg_mt_range = scope_reg == SCOPE_RANGE;
  assign rg_mt_lo = line_reg;
  assign rg_mt_hi = range_by_line ? line_reg : range_high;
  assign rg_mt_wb_claim = claim_reg;

endmodule
