// Data retire queue
module akg_data_retire #(
    parameter DEPTH    = 16,
    parameter THROTTLE = 4,
    parameter WQ_DEPTH = 16,
    parameter ROW_W    = 15,
    parameter TAG_W    = 23,
    parameter FILL_W   = 3,
    parameter PEND_WAIT_W = 4,
    parameter DEPTH_W  = $clog2(DEPTH),
    parameter WQ_W     = $clog2(WQ_DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire             fail_valid,
    input wire [ROW_W-1:0] fail_row,
    input wire [TAG_W-1:0] fail_tag,
    input wire             fail_scrub,
    input wire             fail_rmw,
    input wire             fail_clean,
    input wire             fail_fill,
    input wire [FILL_W-1:0] fail_fill_entry,
    input wire             scrub_stale,

    input wire             fill_valid,
    input wire [ROW_W-1:0] fill_row,
    input wire             apply_valid,
    input wire [ROW_W-1:0] apply_row,
    input wire [WQ_DEPTH-1:0] apply_slots,
    input  wire             pend_hit,
    input  wire             pend_write,
    input  wire [ROW_W-1:0] pend_write_row,

    input  wire [ROW_W-1:0] evict_row,
    input  wire [TAG_W-1:0] evict_tag,
    output wire             evict_drop,
    input  wire             defer_valid,
    input  wire [ WQ_W-1:0] defer_idx,
    input  wire [ROW_W-1:0] defer_row,
    input  wire [TAG_W-1:0] defer_tag,
    input  wire             reissue_valid,
    input  wire [ WQ_W-1:0] reissue_idx,
    output wire [ROW_W-1:0] snap_row,
    output wire [TAG_W-1:0] snap_tag,
    input  wire             snap_fill_hit,
    input  wire [FILL_W-1:0] snap_fill_entry,
    input  wire             fill_settle,
    input  wire [FILL_W-1:0] fill_settle_entry,

    output wire             rt_valid,
    output wire [ROW_W-1:0] rt_row,
    output wire [TAG_W-1:0] rt_tag,
    output wire             rt_any,
    output wire             rt_clean,
    input  wire             rt_ready,
    input  wire             done_valid,
    input  wire             done_retry,

    output wire throttle
);

  // Entry fields, packed for updates
  localparam ENTRY_W     = ROW_W + TAG_W + 3;
  localparam FIELD_CLEAN = ROW_W + TAG_W;
  localparam FIELD_VOID  = ROW_W + TAG_W + 1;
  localparam FIELD_ANY   = ROW_W + TAG_W + 2;

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] any_reg;
  reg [DEPTH-1:0] void_reg;
  reg [DEPTH-1:0] clean_reg;
  reg [ROW_W-1:0] row_reg[0:DEPTH-1];
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH_W-1:0] head_reg;
  reg head_valid_reg;
  reg [ENTRY_W-1:0] head_entry_reg;
  wire head_any;
  wire head_void;
  wire head_clean;
  wire [ROW_W-1:0] head_row;
  wire [TAG_W-1:0] head_tag;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W:0] count_reg;
  reg raise_reg;
  reg [ROW_W-1:0] raise_row_reg;
  reg [TAG_W-1:0] raise_tag_reg;
  reg raise_any_reg;
  reg raise_rmw_reg;
  reg raise_clean_reg;
  wire raise_valid;
  wire raise_flag;
  wire raise_flagged;
  wire raise_drop;
  wire raise_snap;
  reg inflight_reg;
  reg [DEPTH-1:0] fail_match;
  reg [DEPTH-1:0] match_reg;
  wire [DEPTH-1:0] tail_sel;
  wire same_row;
  reg [DEPTH-1:0] write_match;
  reg [DEPTH-1:0] fill_match;
  reg [DEPTH-1:0] drop_match;
  reg [DEPTH-1:0] snap_match;
  reg [1:0] snap_valid_reg;
  reg [WQ_W-1:0] snap_idx_reg[0:1];
  reg [ROW_W-1:0] snap_row_reg[0:1];
  reg [TAG_W-1:0] snap_tag_reg[0:1];
  reg [WQ_DEPTH-1:0] defer_drop_reg;
  wire snap_drop;
  wire queued_drop;
  wire [DEPTH-1:0] head_sel;
  wire [DEPTH-1:0] succ_sel;
  wire [DEPTH-1:0] next_head_sel;
  wire [DEPTH-1:0] merge_sel;
  wire raise_clean_now;
  wire push;
  wire pop;
  wire fail_applied;
  wire raise_applied;
  wire snap_applied;
  wire evict_applied;
  wire head_applied;
  wire [ENTRY_W-1:0] raise_entry;
  reg [DEPTH-1:0] valid_next;
  reg [ENTRY_W-1:0] entry_next[0:DEPTH-1];
  wire [DEPTH_W-1:0] succ_idx;
  wire [ENTRY_W-1:0] succ_entry;
  wire succ_place;
  wire succ_filled;
  wire succ_written;
  wire head_place;
  wire head_written;
  integer i;

  // Update one entry
  // Only a write that lands in the array clears the flag. A failed read-modify-write that joins
  // an entry for the same line keeps the entry's flag, because it changed nothing. A fill
  // replaces the failed line, so a waiting entry for its row is voided and popped without an
  // offer. The raised fields come in as arguments, because an always @* block that calls the
  // function does not wake on module signals read inside it.
  function automatic [ENTRY_W-1:0] update_entry;
    input [ENTRY_W-1:0] entry;
    input [ENTRY_W-1:0] raised;
    input               raised_flag;
    input               merge;
    input               place;
    input               written;
    input               voiding;
    begin
      update_entry = entry;
      if (merge) begin
        update_entry[FIELD_ANY]  = entry[FIELD_ANY] || raised[FIELD_ANY];
        update_entry[FIELD_VOID] = 1'b0;
        if (!raised[FIELD_ANY]) update_entry[TAG_W-1:0] = raised[TAG_W-1:0];
        if (written) update_entry[FIELD_CLEAN] = 1'b0;
        else if (!raised[FIELD_ANY] && (entry[TAG_W-1:0] != raised[TAG_W-1:0]))
          update_entry[FIELD_CLEAN] = raised_flag;
        else if (raised_flag) update_entry[FIELD_CLEAN] = 1'b1;
      end else if (place) update_entry = raised;
      else if (written) begin
        update_entry[FIELD_CLEAN] = 1'b0;
        if (voiding) update_entry[FIELD_VOID] = 1'b1;
      end
    end
  endfunction

  // Test rows against the write landing now
  assign fail_applied  = apply_valid && (apply_row == fail_row);
  assign raise_applied = apply_valid && (apply_row == raise_row_reg);
  assign snap_applied  = apply_valid && (apply_row == snap_row_reg[1]);
  assign evict_applied = apply_valid && (apply_row == evict_row);
  assign head_applied  = apply_valid && (apply_row == head_row);

  // Register a failed read at D3
  always @(posedge clk) begin
    if (!rst_n) raise_reg <= 1'b0;
    else raise_reg <= fail_valid;
  end

  always @(posedge clk) begin
    raise_row_reg   <= fail_row;
    raise_tag_reg   <= fail_tag;
    raise_any_reg   <= fail_scrub;
    raise_rmw_reg   <= fail_rmw;
    raise_clean_reg <= fail_clean && !fail_applied;
  end

  // Drop stale scrub retires
  // A write that landed on the row after the scrub read makes it stale. A write still queued for
  // the row is left alone, which keeps the queue's row match off this path, and the retire then
  // acts on the line as that write leaves it.
  assign raise_valid = raise_reg && !(raise_any_reg && scrub_stale);

  // Compare entry rows
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      fail_match[i] = valid_reg[i] && (row_reg[i] == fail_row);
      write_match[i] = valid_reg[i] && apply_valid && (row_reg[i] == apply_row);
      fill_match[i] = valid_reg[i] && fill_valid && (row_reg[i] == fill_row);
      drop_match[i] = valid_reg[i] && clean_reg[i] && (row_reg[i] == evict_row) &&
          (tag_reg[i] == evict_tag);
      snap_match[i] = valid_reg[i] && clean_reg[i] && (row_reg[i] == snap_row_reg[1]) &&
          (tag_reg[i] == snap_tag_reg[1]);
    end
  end

  // Keep a committed retire for one more cycle
  // An eviction that commits in the cycle before the retire's T4 reaches D2 one cycle after the
  // retire leaves the queue, and the line's flag must still drop it.
  reg last_valid_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg [TAG_W-1:0] last_tag_reg;
  wire last_drop;
  wire last_snap;

  always @(posedge clk) begin
    if (!rst_n) last_valid_reg <= 1'b0;
    else last_valid_reg <= done_valid && !done_retry && head_clean && !head_applied;
  end

  always @(posedge clk) begin
    last_row_reg <= head_row;
    last_tag_reg <= head_tag;
  end

  assign last_drop = last_valid_reg && (last_row_reg == evict_row) && (last_tag_reg == evict_tag);
  assign last_snap = last_valid_reg && (last_row_reg == snap_row_reg[1]) &&
      (last_tag_reg == snap_tag_reg[1]);

  // Drop evictions of clean failed lines
  // A failure still at D3 counts too.
  assign raise_flag = raise_rmw_reg && raise_clean_reg;
  assign raise_flagged = raise_reg && raise_flag;
  assign raise_drop = raise_flagged && (raise_row_reg == evict_row) && (raise_tag_reg == evict_tag);
  assign raise_snap = raise_flagged && (raise_row_reg == snap_row_reg[1]) &&
      (raise_tag_reg == snap_tag_reg[1]);
  assign queued_drop = (|drop_match) || raise_drop || last_drop;
  assign snap_drop = ((|snap_match) || last_snap || raise_snap) && !snap_applied;

  // Drop an eviction of a line whose fill raises its clean retire now
  wire fill_drop;

  assign fill_drop = fail_fill && fail_clean && (fail_row == evict_row) && (fail_tag == evict_tag);

  // Decide deferred eviction drops
  // The decision is taken in the cycle the eviction would have reached D2, which keeps its commit
  // order among failed writes of the row. A reissue reaches D2 later and reads it there. When the
  // line was installed by a fill that has not raised its retire yet, the decision waits for that
  // fill. The fill lands before the eviction reissues, so it raises its retire by then or in the
  // reissue's own D2 cycle, which holds no op that can fail. An older write to the row may be
  // decided after the decision, so a write that lands on the row clears the decision until the
  // eviction reissues.
  reg [WQ_DEPTH-1:0] late_reg;
  reg [FILL_W-1:0] late_entry_reg[0:WQ_DEPTH-1];
  wire snap_fill_now;
  wire reissue_drop;

  assign snap_row = snap_row_reg[1];
  assign snap_tag = snap_tag_reg[1];
  assign snap_fill_now = snap_fill_hit && fail_fill && (fail_fill_entry == snap_fill_entry);
  assign reissue_drop = defer_drop_reg[reissue_idx] || (late_reg[reissue_idx] && fail_fill &&
      (late_entry_reg[reissue_idx] == fail_fill_entry) && fail_clean);
  assign evict_drop = (reissue_valid ? reissue_drop : (queued_drop || fill_drop)) &&
      !evict_applied;

  always @(posedge clk) begin
    if (!rst_n) snap_valid_reg <= 2'b00;
    else snap_valid_reg <= {snap_valid_reg[0], defer_valid};
  end

  always @(posedge clk) begin
    snap_idx_reg[0] <= defer_idx;
    snap_row_reg[0] <= defer_row;
    snap_tag_reg[0] <= defer_tag;
    snap_idx_reg[1] <= snap_idx_reg[0];
    snap_row_reg[1] <= snap_row_reg[0];
    snap_tag_reg[1] <= snap_tag_reg[0];
  end

  // Settle waiting decisions when their fill raises its retire or has none to raise
  always @(posedge clk) begin
    if (!rst_n) late_reg <= {WQ_DEPTH{1'b0}};
    else begin
      for (i = 0; i < WQ_DEPTH; i = i + 1) begin
        if (snap_valid_reg[1] && (snap_idx_reg[1] == i[WQ_W-1:0]))
          late_reg[i] <= snap_fill_hit && !snap_fill_now &&
              !(fill_settle && (fill_settle_entry == snap_fill_entry));
        else if ((fail_fill && (late_entry_reg[i] == fail_fill_entry)) ||
                 (fill_settle && (late_entry_reg[i] == fill_settle_entry)))
          late_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if (snap_valid_reg[1] && (snap_idx_reg[1] == i[WQ_W-1:0])) begin
        defer_drop_reg[i] <= (snap_drop || (snap_fill_now && fail_clean)) && !snap_applied;
        late_entry_reg[i] <= snap_fill_entry;
      end else if (apply_valid && apply_slots[i])
        defer_drop_reg[i] <= 1'b0;
      else if (late_reg[i] && fail_fill && (late_entry_reg[i] == fail_fill_entry) && fail_clean)
        defer_drop_reg[i] <= 1'b1;
    end
  end

  // Match the failed row a cycle ahead
  // The match is corrected for this cycle's push and pop, and the next cycle's head is left out
  // of it, so the merge decision at D3 starts at registers. A push into a full queue that pops
  // takes the popped head's slot, so the push term is kept apart from the head's own match.
  assign head_sel = {{(DEPTH - 1) {1'b0}}, 1'b1} << head_reg;
  assign succ_sel = {head_sel[DEPTH-2:0], head_sel[DEPTH-1]};
  assign tail_sel = {{(DEPTH - 1) {1'b0}}, 1'b1} << tail_reg;
  assign next_head_sel = pop ? succ_sel : head_sel;
  assign same_row = (fail_row == raise_row_reg);

  always @(posedge clk) begin
    match_reg <= ((fail_match & ~head_sel) | (tail_sel & {DEPTH{push && same_row}})) &
        ~next_head_sel;
  end

  // Merge retires by row
  // The head is left alone, because it is offered to the tag pipe or already in flight.
  assign merge_sel = match_reg;
  assign raise_clean_now = raise_clean_reg && !raise_applied;
  assign push = raise_valid && (merge_sel == {DEPTH{1'b0}});
  assign pop = (done_valid && !done_retry) || (head_valid_reg && head_void && !inflight_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      head_reg <= {DEPTH_W{1'b0}};
      tail_reg <= {DEPTH_W{1'b0}};
      count_reg <= {(DEPTH_W + 1) {1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= succ_idx;
      count_reg <= count_reg + {{DEPTH_W{1'b0}}, push} - {{DEPTH_W{1'b0}}, pop};
      if (done_valid) inflight_reg <= 1'b0;
      else if (rt_valid && rt_ready) inflight_reg <= 1'b1;
    end
  end

  // Update entry fields
  // A push writes raise_entry whole. The head is never voided, because the tag pipe may hold it.
  assign raise_entry = {raise_any_reg, 1'b0, raise_rmw_reg && raise_clean_now, raise_row_reg,
      raise_tag_reg};

  // Clear the popped head before the push, because a full queue that pops takes the push there
  always @* begin
    valid_next = valid_reg;
    if (pop) valid_next[head_reg] = 1'b0;
    if (push) valid_next[tail_reg] = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1)
      entry_next[i] = update_entry(
          {any_reg[i], void_reg[i], clean_reg[i], row_reg[i], tag_reg[i]}, raise_entry,
          raise_flag, raise_valid && merge_sel[i], push && tail_sel[i],
          write_match[i] || fill_match[i], fill_match[i] && !head_sel[i]);
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1)
      {any_reg[i], void_reg[i], clean_reg[i], row_reg[i], tag_reg[i]} <= entry_next[i];
  end

  // Keep a copy of the head entry
  // The outputs and the head's own tests read this copy, which keeps the select by head_reg off
  // the paths into the tag pipe. The copy takes the update of the entry that is head next cycle,
  // applied to that entry's registers, so the late terms pass through no select. No raise merges
  // into the head, and the head is never voided.
  assign succ_idx = head_reg + 1'b1;
  assign succ_entry = {any_reg[succ_idx], void_reg[succ_idx], clean_reg[succ_idx],
      row_reg[succ_idx], tag_reg[succ_idx]};
  assign succ_place = push && (tail_reg == succ_idx);
  assign succ_filled = valid_reg[succ_idx] && fill_valid && (row_reg[succ_idx] == fill_row);
  assign succ_written = succ_filled ||
      (valid_reg[succ_idx] && apply_valid && (apply_row == row_reg[succ_idx]));
  assign head_any = head_entry_reg[FIELD_ANY];
  assign head_void = head_entry_reg[FIELD_VOID];
  assign head_clean = head_entry_reg[FIELD_CLEAN];
  assign head_row = head_entry_reg[TAG_W+:ROW_W];
  assign head_tag = head_entry_reg[TAG_W-1:0];
  assign head_place = push && (tail_reg == head_reg);
  assign head_written = head_valid_reg &&
      (head_applied || (fill_valid && (head_row == fill_row)));

  always @(posedge clk) begin
    if (!rst_n) head_valid_reg <= 1'b0;
    else if (pop) head_valid_reg <= valid_reg[succ_idx] || succ_place;
    else head_valid_reg <= head_valid_reg || head_place;
  end

  // Follow head_reg to entry 0 in reset
  always @(posedge clk) begin
    if (!rst_n) head_entry_reg <= entry_next[0];
    else if (pop)
      head_entry_reg <= update_entry(succ_entry, raise_entry, raise_flag,
          raise_valid && merge_sel[succ_idx], succ_place, succ_written, succ_filled);
    else
      head_entry_reg <= update_entry(head_entry_reg, raise_entry, raise_flag, 1'b0, head_place,
          head_written, 1'b0);
  end

  // Wait for undecided writes to the head's row
  // Such a write may still land after the retire's T4, so the head is offered only once the
  // writes to its row are decided, or after a bounded wait with its flag clear. The match is
  // registered, which keeps a new head from being offered in its first cycle. An offer is held
  // until the tag pipe takes it.
  reg pend_reg;
  reg pend_write_reg;
  reg [ROW_W-1:0] pend_write_row_reg;
  reg pend_fresh_reg;
  reg offered_reg;
  reg [PEND_WAIT_W-1:0] pend_wait_reg;
  wire pend_hold;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= 1'b0;
      pend_write_reg <= 1'b0;
      pend_fresh_reg <= 1'b0;
      pend_wait_reg <= {PEND_WAIT_W{1'b0}};
      offered_reg <= 1'b0;
    end else begin
      pend_reg <= pend_hit || (pend_write && (pend_write_row == head_row)) ||
          (pend_write_reg && (pend_write_row_reg == head_row));
      pend_write_reg <= pend_write;
      pend_fresh_reg <= head_valid_reg && !pop;
      if (pop || !head_valid_reg) pend_wait_reg <= {PEND_WAIT_W{1'b0}};
      else if (pend_hold && pend_fresh_reg) pend_wait_reg <= pend_wait_reg + 1'b1;
      offered_reg <= rt_valid && !rt_ready;
    end
  end

  always @(posedge clk) begin
    pend_write_row_reg <= pend_write_row;
  end

  assign pend_hold = !offered_reg && (!pend_fresh_reg || (pend_reg && !(&pend_wait_reg)));

  // Offer the head
  assign rt_valid = head_valid_reg && !head_void && !inflight_reg && !pend_hold;
  assign rt_row   = head_row;
  assign rt_tag   = head_tag;
  assign rt_any   = head_any;
  assign rt_clean = head_clean && !pend_reg;
  assign throttle = (count_reg >= THROTTLE[DEPTH_W:0]);

endmodule
