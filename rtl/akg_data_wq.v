// Data work queue
`include "akg_defs.vh"

module akg_data_wq #(
    parameter DEPTH   = 16,
    parameter ROW_W   = 15,
    parameter WBUF_W  = 4,
    parameter TAG_W   = 23,
    parameter DEPTH_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire push_valid,
    input wire push_op,
    input wire push_defer,
    input wire push_rewrite,
    input wire [ROW_W-1:0] push_row,
    input wire [1:0] push_halves,
    input wire [`AKG_DOP_W-1:0] push_kind,
    input wire [`AKG_SLOT_W-1:0] push_slot,
    input wire [1:0] push_half,
    input wire [1:0] push_half_full,
    input wire [WBUF_W-1:0] push_wbuf,
    input wire [TAG_W-1:0] push_tag,
    input wire push_dirty,
    output wire [DEPTH_W-1:0] tail_idx,
    output wire [DEPTH_W:0] count,

    input  wire [ROW_W-1:0] query_row,
    output wire             query_write_hit,
    input  wire [ROW_W-1:0] check_row,
    input  wire [ROW_W-1:0] line_row,
    input  wire [TAG_W-1:0] line_tag,
    output wire             check_hit,
    output wire [DEPTH-1:0] line_slots,

    input wire               upd_valid,
    input wire [DEPTH_W-1:0] upd_idx,
    input wire               upd_cancel,
    input wire               rewrite_valid,
    input wire [      575:0] merge_data,
    input wire               fill_valid,
    input wire [DEPTH_W-1:0] fill_idx,
    input wire [      575:0] fill_data,

    output wire head_valid,
    output wire head_defer,
    output wire head_ready,
    output wire [DEPTH_W-1:0] head_idx,
    output wire [ROW_W-1:0] head_row,
    output wire [1:0] head_halves,
    output wire [575:0] head_data,
    output wire [`AKG_DOP_W-1:0] head_kind,
    output wire [`AKG_SLOT_W-1:0] head_slot,
    output wire [1:0] head_half,
    output wire [1:0] head_half_full,
    output wire [WBUF_W-1:0] head_wbuf,
    output wire [TAG_W-1:0] head_tag,
    output wire head_dirty,
    input wire land_go,
    input wire reissue_go
);

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] defer_reg;
  reg [DEPTH-1:0] rewrite_reg;
  reg [DEPTH-1:0] ready_reg;
  reg [DEPTH-1:0] cancel_reg;
  reg [DEPTH-1:0] valid_next;
  reg [DEPTH-1:0] defer_next;
  reg [DEPTH-1:0] ready_next;
  reg [DEPTH-1:0] cancel_next;
  reg [ROW_W-1:0] row_reg[0:DEPTH-1];
  reg [1:0] halves_reg[0:DEPTH-1];
  reg [1:0] halves_next[0:DEPTH-1];
  reg [`AKG_DOP_W-1:0] kind_reg[0:DEPTH-1];
  reg [`AKG_SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [1:0] half_reg[0:DEPTH-1];
  reg [1:0] half_full_reg[0:DEPTH-1];
  reg [WBUF_W-1:0] wbuf_reg[0:DEPTH-1];
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH-1:0] dirty_reg;
  wire [575:0] entry_data[0:DEPTH-1];
  reg head_wrap_reg;
  reg [DEPTH-1:0] head_sel_reg;
  reg [DEPTH-1:0] head_sel_next;
  reg [DEPTH-1:0] data_sel_reg;
  reg push_reg;
  reg [DEPTH-1:0] last_sel_reg;
  reg push_defer_reg;
  reg push_rewrite_reg;
  reg [ROW_W-1:0] push_row_reg;
  reg [1:0] push_halves_reg;
  wire [DEPTH-1:0] last_sel;
  wire [DEPTH-1:0] defer_now;
  wire [DEPTH-1:0] rewrite_now;
  wire [DEPTH-1:0] ready_now;
  wire [DEPTH-1:0] cancel_now;
  reg [ROW_W-1:0] row_now[0:DEPTH-1];
  reg [1:0] halves_now[0:DEPTH-1];
  reg tail_wrap_reg;
  reg [DEPTH-1:0] tail_base_reg;
  wire tail_wrap;
  wire [DEPTH-1:0] tail_sel;
  wire [DEPTH-1:0] valid_now;
  wire [DEPTH_W-1:0] head_index;
  wire [DEPTH_W-1:0] tail_index;
  wire [DEPTH_W:0] count_now;

  wire head_cancel;
  wire head_convert;
  wire pop;
  wire [DEPTH-1:0] tail_open;
  wire [DEPTH-1:0] upd_sel;
  wire [DEPTH-1:0] fill_sel;
  reg [DEPTH-1:0] query_match;
  reg [DEPTH-1:0] check_match;
  reg [DEPTH-1:0] check_same;
  reg [ROW_W-1:0] head_row_sel;
  reg head_valid_reg;
  reg head_defer_reg;
  reg head_ready_reg;
  reg head_cancel_reg;
  reg head_write_reg;
  wire [DEPTH-1:0] after_sel;
  reg [DEPTH-1:0] write_kind;
  reg [1:0] halves_stay;
  reg [1:0] halves_after;
  reg [1:0] head_halves_reg;
  reg [575:0] head_data_sel;
  reg [`AKG_DOP_W-1:0] head_kind_reg;
  reg [`AKG_DOP_W-1:0] kind_stay;
  reg [`AKG_DOP_W-1:0] kind_after;
  reg [`AKG_SLOT_W-1:0] head_slot_sel;
  reg [1:0] head_half_reg;
  reg [1:0] half_stay;
  reg [1:0] half_after;
  reg [1:0] head_half_full_reg;
  reg [1:0] half_full_stay;
  reg [1:0] half_full_after;
  reg [WBUF_W-1:0] head_wbuf_sel;
  reg [TAG_W-1:0] head_tag_sel;
  reg head_dirty_sel;
  integer i;

  // Encode a one-hot pointer
  function [DEPTH_W-1:0] sel_index;
    input [DEPTH-1:0] sel;
    integer k;
    begin
      sel_index = {DEPTH_W{1'b0}};
      for (k = 0; k < DEPTH; k = k + 1) begin
        if (sel[k]) sel_index = sel_index | k[DEPTH_W-1:0];
      end
    end
  endfunction

  // Select the head entry
  // One-hot pointers make the selects AND-OR trees. The wide data select has its own copy of the
  // head pointer to keep its fan-out off the control fields.
  always @* begin
    head_row_sel  = {ROW_W{1'b0}};
    head_data_sel = {576{1'b0}};
    head_slot_sel = {`AKG_SLOT_W{1'b0}};
    head_wbuf_sel = {WBUF_W{1'b0}};
    head_tag_sel  = {TAG_W{1'b0}};
    head_dirty_sel = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      head_row_sel  = head_row_sel | (row_reg[i] & {ROW_W{head_sel_reg[i]}});
      head_data_sel = head_data_sel | (entry_data[i] & {576{data_sel_reg[i]}});
      head_slot_sel = head_slot_sel | (slot_reg[i] & {`AKG_SLOT_W{head_sel_reg[i]}});
      head_wbuf_sel = head_wbuf_sel | (wbuf_reg[i] & {WBUF_W{head_sel_reg[i]}});
      head_tag_sel  = head_tag_sel | (tag_reg[i] & {TAG_W{head_sel_reg[i]}});
      head_dirty_sel = head_dirty_sel | (dirty_reg[i] & head_sel_reg[i]);
    end
  end

  assign head_valid = head_valid_reg;
  assign head_defer = head_defer_reg;
  assign head_ready = head_ready_reg;
  assign head_idx = head_index;
  assign head_row = head_row_sel;
  assign head_halves = head_halves_reg;
  assign head_data = head_data_sel;
  assign head_kind = head_kind_reg;
  assign head_slot = head_slot_sel;
  assign head_half = head_half_reg;
  assign head_half_full = head_half_full_reg;
  assign head_wbuf = head_wbuf_sel;
  assign head_tag = head_tag_sel;
  assign head_dirty = head_dirty_sel;
  assign tail_idx = tail_index;
  assign count = count_now;

  // Pop the head
  // A reissued write stays as its own land entry.
  assign head_cancel = head_cancel_reg;
  assign head_convert = reissue_go && head_write_reg;
  assign pop = land_go || head_cancel || (reissue_go && !head_convert);

  // Match rows against pending writes
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      query_match[i] = valid_now[i] && (row_now[i] == query_row) &&
          ((!defer_now[i] && !rewrite_now[i]) || (defer_now[i] && (kind_reg[i] == `AKG_DOP_WRITE)));
      check_match[i] = valid_now[i] && (row_now[i] == check_row) &&
          (!defer_now[i] || (kind_reg[i] == `AKG_DOP_WRITE));
    end
  end

  // Find the entries of the line that lands next
  // The line at D2 is matched and registered for the write's D3, which keeps the compares off the
  // retire unit's mask updates. The tag keeps a write to a way's previous line out of the deferred
  // ops of a line that a fill has since put in the way. An entry pushed in the last cycle is left
  // out, because its snapshot a cycle later takes the write itself. A read that reissues in the
  // cycle of the match leaves the queue, but it still matches at its D1, because a younger write
  // decided then lands after its read.
  reg [DEPTH-1:0] line_slots_reg;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1)
      check_same[i] = valid_reg[i] && (row_reg[i] == line_row) && (tag_reg[i] == line_tag);
  end

  always @(posedge clk) line_slots_reg <= check_same;

  assign line_slots = line_slots_reg;

  assign query_write_hit = |query_match;
  assign check_hit = |check_match;

  // Update entry state
  // The entry pushed in the last cycle takes its state from the push registers and sees no other
  // change in this cycle.
  always @* begin
    valid_next  = valid_now;
    defer_next  = defer_now;
    ready_next  = ready_now;
    cancel_next = cancel_now;

    for (i = 0; i < DEPTH; i = i + 1) begin
      if (upd_sel[i]) begin
        ready_next[i]  = 1'b1;
        cancel_next[i] = upd_cancel;
      end
      if (fill_sel[i]) ready_next[i] = 1'b1;

      if (head_convert && head_sel_reg[i]) begin
        defer_next[i]  = 1'b0;
        ready_next[i]  = 1'b0;
        cancel_next[i] = 1'b0;
      end

      if (pop && head_sel_reg[i]) valid_next[i] = 1'b0;
    end
  end

  // Apply a push a cycle late
  // The late push decision only loads the push registers and a one-hot copy of the pushed entry,
  // so it drives no per-entry logic and the flag has no fan-out into every entry's fields. A
  // pushed rewrite is ready at once, and any other entry waits for its data.
  assign tail_sel = push_reg ? {tail_base_reg[DEPTH-2:0], tail_base_reg[DEPTH-1]} : tail_base_reg;
  assign tail_wrap = tail_wrap_reg ^ (push_reg && tail_base_reg[DEPTH-1]);
  assign last_sel = last_sel_reg;
  assign valid_now = valid_reg | last_sel;
  assign defer_now = (defer_reg & ~last_sel) | (last_sel & {DEPTH{push_defer_reg}});
  assign rewrite_now = (rewrite_reg & ~last_sel) | (last_sel & {DEPTH{push_rewrite_reg}});
  assign ready_now = (ready_reg & ~last_sel) | (last_sel & {DEPTH{push_rewrite_reg}});
  assign cancel_now = cancel_reg & ~last_sel;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      row_now[i] = last_sel[i] ? push_row_reg : row_reg[i];
      halves_now[i] = last_sel[i] ? push_halves_reg : halves_reg[i];
    end
  end

  always @(posedge clk) begin
    push_defer_reg <= push_defer;
    push_rewrite_reg <= push_rewrite;
    push_row_reg <= push_row;
    push_halves_reg <= push_halves;
  end

  // Advance the pointers
  // The count is the difference of rotating pointers with wrap bits, so neither late decision
  // passes through an adder.
  assign head_index = sel_index(head_sel_reg);
  assign tail_index = sel_index(tail_sel);
  assign count_now  = {tail_wrap, tail_index} - {head_wrap_reg, head_index};

  always @* begin
    head_sel_next = pop ? {head_sel_reg[DEPTH-2:0], head_sel_reg[DEPTH-1]} : head_sel_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      defer_reg <= {DEPTH{1'b0}};
      rewrite_reg <= {DEPTH{1'b0}};
      ready_reg <= {DEPTH{1'b0}};
      cancel_reg <= {DEPTH{1'b0}};
      head_wrap_reg <= 1'b0;
      head_sel_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      data_sel_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      push_reg <= 1'b0;
      last_sel_reg <= {DEPTH{1'b0}};
      tail_wrap_reg <= 1'b0;
      tail_base_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      valid_reg   <= valid_next;
      defer_reg   <= defer_next;
      rewrite_reg <= rewrite_now;
      ready_reg   <= ready_next;
      cancel_reg  <= cancel_next;
      if (pop && head_sel_reg[DEPTH-1]) head_wrap_reg <= !head_wrap_reg;
      head_sel_reg <= head_sel_next;
      data_sel_reg <= head_sel_next;
      push_reg <= push_valid;
      last_sel_reg <= tail_sel & {DEPTH{push_valid}};
      tail_wrap_reg <= tail_wrap;
      tail_base_reg <= tail_sel;
    end
  end

  // Store entry fields
  // Op fields are written into the free tail entry before the push is decided. A rewrite uses
  // only its row and halves, so fields left by an op that was not pushed do no harm.
  assign tail_open = tail_sel & ~valid_now;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      halves_next[i] = halves_now[i];
      if (head_convert && head_sel_reg[i]) halves_next[i] = head_half_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (last_sel[i]) row_reg[i] <= push_row_reg;
      halves_reg[i] <= halves_next[i];
      if (push_op && tail_open[i]) begin
        kind_reg[i] <= push_kind;
        slot_reg[i] <= push_slot;
        half_reg[i] <= push_half;
        half_full_reg[i] <= push_half_full;
        wbuf_reg[i] <= push_wbuf;
        tag_reg[i] <= push_tag;
        dirty_reg[i] <= push_dirty;
      end
    end
  end

  // Look ahead at the next head
  // The head's flags and fields are registered from the next state of the entry that will be the
  // head, so the bank enable and pop paths start at registers. An entry pushed in this cycle is
  // left out, which costs an op pushed into an empty queue one cycle. The values for a pop and for
  // none are formed apart from the late land and reissue decisions, which only pick between them
  // at the end. A converted head keeps no defer, ready or cancel flag and takes its half mask.
  assign after_sel = {head_sel_reg[DEPTH-2:0], head_sel_reg[DEPTH-1]};

  reg [DEPTH-1:0] ready_base;
  reg [DEPTH-1:0] cancel_base;
  wire [DEPTH-1:0] landable_base;
  wire [DEPTH-1:0] cancelable_base;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      ready_base[i]  = ready_now[i] || upd_sel[i] || fill_sel[i];
      cancel_base[i] = upd_sel[i] ? upd_cancel : cancel_now[i];
    end
  end

  assign landable_base = valid_now & ~defer_now & ready_base & ~cancel_base;
  assign cancelable_base = valid_now & ~defer_now & cancel_base;

  always @* begin
    halves_stay = 2'b00;
    halves_after = 2'b00;
    kind_stay = {`AKG_DOP_W{1'b0}};
    kind_after = {`AKG_DOP_W{1'b0}};
    half_stay = 2'b00;
    half_after = 2'b00;
    half_full_stay = 2'b00;
    half_full_after = 2'b00;
    for (i = 0; i < DEPTH; i = i + 1) begin
      write_kind[i] = (kind_reg[i] == `AKG_DOP_WRITE);
      halves_stay = halves_stay | (halves_now[i] & {2{head_sel_reg[i]}});
      halves_after = halves_after | (halves_now[i] & {2{after_sel[i]}});
      kind_stay = kind_stay | (kind_reg[i] & {`AKG_DOP_W{head_sel_reg[i]}});
      kind_after = kind_after | (kind_reg[i] & {`AKG_DOP_W{after_sel[i]}});
      half_stay = half_stay | (half_reg[i] & {2{head_sel_reg[i]}});
      half_after = half_after | (half_reg[i] & {2{after_sel[i]}});
      half_full_stay = half_full_stay | (half_full_reg[i] & {2{head_sel_reg[i]}});
      half_full_after = half_full_after | (half_full_reg[i] & {2{after_sel[i]}});
    end
  end

  wire valid_stay = |(valid_now & head_sel_reg);
  wire valid_after = |(valid_now & after_sel);
  wire defer_stay = |(defer_now & head_sel_reg);
  wire defer_after = |(defer_now & after_sel);
  wire ready_stay = |(landable_base & head_sel_reg);
  wire ready_after = |(landable_base & after_sel);
  wire cancel_stay = |(cancelable_base & head_sel_reg);
  wire cancel_after = |(cancelable_base & after_sel);
  wire write_stay = |(write_kind & head_sel_reg);
  wire write_after = |(write_kind & after_sel);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg  <= 1'b0;
      head_defer_reg  <= 1'b0;
      head_ready_reg  <= 1'b0;
      head_cancel_reg <= 1'b0;
      head_write_reg  <= 1'b0;
    end else begin
      head_valid_reg  <= pop ? valid_after : valid_stay;
      head_defer_reg  <= pop ? defer_after : (defer_stay && !head_convert);
      head_ready_reg  <= pop ? ready_after : (ready_stay && !head_convert);
      head_cancel_reg <= pop ? cancel_after : (cancel_stay && !head_convert);
      head_write_reg  <= pop ? write_after : write_stay;
    end
  end

  always @(posedge clk) begin
    head_halves_reg <= pop ? halves_after : (head_convert ? head_half_reg : halves_stay);
    head_kind_reg <= pop ? kind_after : kind_stay;
    head_half_reg <= pop ? half_after : half_stay;
    head_half_full_reg <= pop ? half_full_after : half_full_stay;
  end

  // Store entry data
  // Each entry is its own register, because the array is too large to be inferred as a memory
  // outside the RAM wrappers. A rewrite candidate writes the free tail entry whether or not it is
  // pushed, which keeps the late push decision off the data enables.
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      reg  [575:0] data_reg;
      wire         merge_write;

      assign upd_sel[e]  = upd_valid && (upd_idx == e);
      assign fill_sel[e] = fill_valid && (fill_idx == e);
      assign merge_write = (rewrite_valid && tail_open[e]) || upd_sel[e];

      always @(posedge clk) begin
        if (fill_sel[e]) data_reg <= fill_data;
        else if (merge_write) data_reg <= merge_data;
      end

      assign entry_data[e] = data_reg;
    end
  endgenerate

endmodule
