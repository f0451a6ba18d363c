// Data retire queue
module akg_data_retire #(
    parameter DEPTH        = 16,
    parameter THROTTLE     = 4,
    parameter WQ_DEPTH     = 16,
    parameter ROW_W        = 15,
    parameter TAG_W        = 23,
    parameter FILL_W       = 3,
    parameter MARGIN       = 8,
    parameter SCRUB_MARGIN = 9,
    parameter OWED_W       = 6,
    parameter DEPTH_W      = $clog2(DEPTH),
    parameter WQ_W         = $clog2(WQ_DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire              fail_valid,
    input wire [ ROW_W-1:0] fail_row,
    input wire [ TAG_W-1:0] fail_tag,
    input wire              fail_scrub,
    input wire              fail_known,
    input wire [       7:0] fail_words,
    input wire              fill_raise,
    input wire [ ROW_W-1:0] fill_raise_row,
    input wire [ TAG_W-1:0] fill_raise_tag,
    input wire [       7:0] fill_raise_words,
    input wire [FILL_W-1:0] fill_raise_entry,
    input wire              scrub_stale,

    input wire                fill_valid,
    input wire [   ROW_W-1:0] fill_row,
    input wire                apply_valid,
    input wire [   ROW_W-1:0] apply_row,
    input wire [   ROW_W-1:0] apply_row_next,
    input wire [   TAG_W-1:0] apply_tag,
    input wire [   TAG_W-1:0] apply_tag_next,
    input wire [         7:0] apply_words,
    input wire [WQ_DEPTH-1:0] apply_slots,

    input  wire [ ROW_W-1:0] evict_row,
    input  wire [ TAG_W-1:0] evict_tag,
    output wire [       7:0] evict_words,
    input  wire              defer_valid,
    input  wire              defer_evict,
    input  wire [  WQ_W-1:0] defer_idx,
    input  wire [ ROW_W-1:0] defer_row,
    input  wire [ TAG_W-1:0] defer_tag,
    input  wire              reissue_valid,
    input  wire [  WQ_W-1:0] reissue_idx,
    output wire [ ROW_W-1:0] snap_row,
    output wire [ TAG_W-1:0] snap_tag,
    input  wire              snap_fill_hit,
    input  wire [FILL_W-1:0] snap_fill_entry,
    input  wire              fill_settle,
    input  wire [FILL_W-1:0] fill_settle_entry,

    input  wire take_op,
    input  wire take_scrub,
    input  wire take_fill,
    input  wire free_op,
    input  wire free_fill,
    output wire room,
    output wire scrub_room,

    output wire             rt_valid,
    output wire [ROW_W-1:0] rt_row,
    output wire [TAG_W-1:0] rt_tag,
    output wire             rt_any,
    input  wire             rt_ready,
    input  wire             done_valid,
    input  wire             done_retry,
    input  wire             done_wb,

    output wire throttle
);

  // Entry fields, packed for updates
  localparam ENTRY_W     = ROW_W + TAG_W + 10;
  localparam FIELD_WORDS = ROW_W + TAG_W;
  localparam FIELD_VOID  = ROW_W + TAG_W + 8;
  localparam FIELD_ANY   = ROW_W + TAG_W + 9;
  localparam [7:0] ALL_WORDS = 8'hff;

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] any_reg;
  reg [DEPTH-1:0] void_reg;
  reg [7:0] words_reg[0:DEPTH-1];
  reg [ROW_W-1:0] row_reg[0:DEPTH-1];
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg [DEPTH_W-1:0] head_reg;
  reg head_valid_reg;
  reg [ENTRY_W-1:0] head_entry_reg;
  wire head_any;
  wire head_void;
  wire [7:0] head_words;
  wire [ROW_W-1:0] head_row;
  wire [TAG_W-1:0] head_tag;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W:0] count_reg;
  reg raise_reg;
  reg [ROW_W-1:0] raise_row_reg;
  reg [TAG_W-1:0] raise_tag_reg;
  reg raise_any_reg;
  reg raise_known_reg;
  reg [7:0] raise_words_reg;
  wire raise_valid;
  wire [7:0] raise_words;
  wire [7:0] fail_mask;
  wire [7:0] create_words;
  wire head_same;
  reg inflight_reg;
  reg [1:0] wait_reg;
  reg [DEPTH-1:0] fail_match;
  reg [DEPTH-1:0] match_reg;
  wire [DEPTH-1:0] tail_sel;
  wire same_row;
  reg [DEPTH-1:0] write_match;
  reg [DEPTH-1:0] fill_match;
  reg [DEPTH-1:0] evict_match;
  reg [DEPTH-1:0] snap_match;
  reg [7:0] evict_queued;
  reg [7:0] snap_queued;
  reg [1:0] snap_valid_reg;
  reg [WQ_W-1:0] snap_idx_reg[0:1];
  reg [ROW_W-1:0] snap_row_reg[0:1];
  reg [TAG_W-1:0] snap_tag_reg[0:1];
  (* keep *) reg [ROW_W-1:0] snap_row_low_reg;
  (* keep *) reg [ROW_W-1:0] snap_row_high_reg;
  (* keep *) reg [TAG_W-1:0] snap_tag_low_reg;
  (* keep *) reg [TAG_W-1:0] snap_tag_high_reg;
  reg [7:0] defer_words_reg[0:WQ_DEPTH-1];
  wire [DEPTH-1:0] head_sel;
  wire [DEPTH-1:0] succ_sel;
  wire [DEPTH-1:0] next_head_sel;
  wire [DEPTH-1:0] merge_sel;
  wire push;
  wire pop;
  wire head_waiting;
  wire [7:0] fail_applied;
  wire [7:0] raise_applied;
  wire [7:0] snap_applied;
  wire [7:0] evict_applied;
  wire [7:0] head_applied;
  wire [ENTRY_W-1:0] raise_entry;
  reg [DEPTH-1:0] valid_next;
  reg [ENTRY_W-1:0] entry_next[0:DEPTH-1];
  wire [DEPTH_W-1:0] succ_idx;
  wire [ENTRY_W-1:0] succ_entry;
  wire succ_place;
  wire succ_filled;
  wire head_place;
  wire head_filled;
  wire head_known;
  wire place_filled;
  integer i;

  // Update one entry
  // The mask holds the words of the line that an applied write changed since memory's copy was
  // last good. A raise that knows the line's state (a failed read-modify-write of a clean line,
  // or a fill) overwrites the mask of the entries for its line. Other raises start from the head
  // when it holds the same line and from all ones otherwise, and leave a merged entry of the same
  // line as it was. A fill replaces the line, so an entry for its row that is not the head is
  // voided. An entry that a raise takes over for another line drops the write landing now, which
  // was matched against the old tag, because the raised mask already holds the new line's write.
  // The raised fields come in as arguments, because an always @* block that calls the function
  // does not wake on module signals read inside it.
  function automatic [ENTRY_W-1:0] update_entry;
    input [ENTRY_W-1:0] entry;
    input [ENTRY_W-1:0] raised;
    input               known;
    input [7:0]         known_words;
    input               merge;
    input               place;
    input [7:0]         applied;
    input               voiding;
    input               filled;
    input               overwrite;
    begin
      update_entry = entry;
      if (place) update_entry = raised;
      else if (merge) begin
        update_entry[FIELD_ANY]  = entry[FIELD_ANY] || raised[FIELD_ANY];
        update_entry[FIELD_VOID] = 1'b0;
        if (!raised[FIELD_ANY]) update_entry[TAG_W-1:0] = raised[TAG_W-1:0];
        if (entry[FIELD_VOID] ||
            (!raised[FIELD_ANY] && (entry[TAG_W-1:0] != raised[TAG_W-1:0])))
          update_entry[FIELD_WORDS+:8] = raised[FIELD_WORDS+:8];
        else begin
          if (known) update_entry[FIELD_WORDS+:8] = known_words;
          update_entry[FIELD_WORDS+:8] = update_entry[FIELD_WORDS+:8] | applied;
        end
      end else begin
        update_entry[FIELD_WORDS+:8] = entry[FIELD_WORDS+:8] | applied;
        if (overwrite) update_entry[FIELD_WORDS+:8] = known_words;
      end
      if (filled) update_entry[FIELD_WORDS+:8] = ALL_WORDS;
      if (voiding) update_entry[FIELD_VOID] = 1'b1;
    end
  endfunction

  // Test lines against the write landing now
  // A write counts only for the line that it was committed to. A write to the way's previous line
  // that waited behind another write to its row can land after a fill has put a new line in the
  // way, so the tag is compared as well as the row. The raise's line and the head's row are
  // compared a cycle ahead with the write that lands next, which keeps the compares off the paths
  // into every entry's mask. The line of a deferred op's snapshot is compared a cycle ahead too.
  // The head's tag is compared in the cycle itself, because a raise that merges into the entry
  // that becomes the head can change its tag.
  reg raise_same_reg;
  reg snap_same_reg;
  reg head_same_row_reg;
  wire [ROW_W-1:0] head_row_next;

  always @(posedge clk) begin
    raise_same_reg <= (apply_row_next == fail_row) && (apply_tag_next == fail_tag);
    snap_same_reg <= (apply_row_next == snap_row_reg[0]) && (apply_tag_next == snap_tag_reg[0]);
    head_same_row_reg <= (apply_row_next == head_row_next);
  end

  assign fail_applied = (apply_valid && (apply_row == fail_row) && (apply_tag == fail_tag)) ?
      apply_words : 8'h00;
  assign raise_applied = (apply_valid && raise_same_reg) ? apply_words : 8'h00;
  assign snap_applied = (apply_valid && snap_same_reg) ? apply_words : 8'h00;
  assign evict_applied = (apply_valid && (apply_row == evict_row) && (apply_tag == evict_tag)) ?
      apply_words : 8'h00;
  assign head_applied = (apply_valid && head_same_row_reg && (apply_tag == head_tag)) ?
      apply_words : 8'h00;

  // Register a failed read at D3
  always @(posedge clk) begin
    if (!rst_n) raise_reg <= 1'b0;
    else raise_reg <= fail_valid;
  end

  // Add the writes that landed while a reissued read or write waited
  // Such writes are younger than the op, so they changed the line after the op found it clean.
  assign fail_mask = fail_words | fail_applied |
      ((reissue_valid && fail_known && !fill_raise) ? defer_words_reg[reissue_idx] : 8'h00);

  always @(posedge clk) begin
    raise_row_reg   <= fail_row;
    raise_tag_reg   <= fail_tag;
    raise_any_reg   <= fail_scrub;
    raise_known_reg <= fail_known;
    raise_words_reg <= fail_mask;
  end

  // Drop stale scrub retires
  // A write that landed on the row after the scrub read makes it stale. A write still queued for
  // the row is left alone, which keeps the queue's row match off this path, and the retire then
  // acts on the line as that write leaves it.
  assign raise_valid = raise_reg && !(raise_any_reg && scrub_stale);

  // Form the mask of a raise
  assign raise_words = raise_words_reg | raise_applied;
  assign head_same = head_valid_reg && !head_void && !head_waiting && !raise_any_reg &&
      (head_row == raise_row_reg) && (head_tag == raise_tag_reg);
  assign create_words = raise_known_reg ? raise_words :
      (head_same ? (head_words | raise_applied) : ALL_WORDS);

  // Compare entry rows
  // A scrub entry that nothing narrowed says nothing about a line, so the lookups skip it. Each
  // half of the entries compares against its own copy of the snapshot's row and tag, so that the
  // snapshot registers do not drive every compare ahead of the mask lookup and the deferred
  // words' write. The copies are marked keep, because synthesis otherwise joins registers that
  // are equal from reset on.
  always @* begin
    evict_queued = 8'h00;
    snap_queued = 8'h00;
    for (i = 0; i < DEPTH; i = i + 1) begin
      fail_match[i] = valid_reg[i] && (row_reg[i] == fail_row);
      write_match[i] = valid_reg[i] && apply_valid && (row_reg[i] == apply_row) &&
          (tag_reg[i] == apply_tag);
      fill_match[i] = valid_reg[i] && fill_valid && (row_reg[i] == fill_row);
      evict_match[i] = valid_reg[i] && !void_reg[i] && !head_sel[i] &&
          !(any_reg[i] && (words_reg[i] == ALL_WORDS)) && (row_reg[i] == evict_row) &&
          (tag_reg[i] == evict_tag);
      snap_match[i] = valid_reg[i] && !void_reg[i] && !head_sel[i] &&
          !(any_reg[i] && (words_reg[i] == ALL_WORDS)) &&
          (row_reg[i] == ((i < DEPTH / 2) ? snap_row_low_reg : snap_row_high_reg)) &&
          (tag_reg[i] == ((i < DEPTH / 2) ? snap_tag_low_reg : snap_tag_high_reg));
      evict_queued = evict_queued | (words_reg[i] & {8{evict_match[i]}});
      snap_queued = snap_queued | (words_reg[i] & {8{snap_match[i]}});
    end
  end

  // Keep a retire that left at its T4 for one more cycle
  // An eviction that commits in the cycle before the retire's T4 reaches D2 one cycle after the
  // retire leaves the queue, and must still find the line's mask.
  reg last_valid_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg [TAG_W-1:0] last_tag_reg;
  reg [7:0] last_words_reg;

  always @(posedge clk) begin
    if (!rst_n) last_valid_reg <= 1'b0;
    else last_valid_reg <= done_valid && !done_retry && !done_wb && head_known;
  end

  always @(posedge clk) begin
    last_row_reg   <= head_row;
    last_tag_reg   <= head_tag;
    last_words_reg <= head_words | head_applied;
  end

  // Look up the mask of a line
  // A raise that knows the line's state goes first, then the oldest entry for the line. Every
  // other entry for the line holds the same mask or was created from it.
  function automatic [7:0] lookup;
    input known_hit;
    input [7:0] known_words;
    input fill_hit;
    input [7:0] fill_words;
    input last_hit;
    input [7:0] last_words;
    input head_hit;
    input [7:0] head_entry_words;
    input queued_hit;
    input [7:0] queued_words;
    input raise_hit;
    input [7:0] raise_create_words;
    begin
      if (known_hit) lookup = known_words;
      else if (fill_hit) lookup = fill_words;
      else if (last_hit) lookup = last_words;
      else if (head_hit) lookup = head_entry_words;
      else if (queued_hit) lookup = queued_words;
      else if (raise_hit) lookup = raise_create_words;
      else lookup = ALL_WORDS;
    end
  endfunction

  wire [7:0] fill_raised;
  wire evict_raise_hit;
  wire snap_raise_hit;
  wire [7:0] evict_found;
  wire [7:0] snap_found;

  assign fill_raised = fill_raise_words | ((apply_valid && (apply_row == fill_raise_row) &&
      (apply_tag == fill_raise_tag)) ? apply_words : 8'h00);
  assign evict_raise_hit = raise_valid && !raise_any_reg && (raise_row_reg == evict_row) &&
      (raise_tag_reg == evict_tag);
  assign snap_raise_hit = raise_valid && !raise_any_reg && (raise_row_reg == snap_row_reg[1]) &&
      (raise_tag_reg == snap_tag_reg[1]);
  assign evict_found = lookup(evict_raise_hit && raise_known_reg, raise_words,
      fill_raise && (fill_raise_row == evict_row) && (fill_raise_tag == evict_tag), fill_raised,
      last_valid_reg && (last_row_reg == evict_row) && (last_tag_reg == evict_tag),
      last_words_reg, head_known && (head_row == evict_row) && (head_tag == evict_tag),
      head_words, |evict_match, evict_queued, evict_raise_hit, create_words);
  assign snap_found = lookup(snap_raise_hit && raise_known_reg, raise_words,
      fill_raise && (fill_raise_row == snap_row_reg[1]) && (fill_raise_tag == snap_tag_reg[1]),
      fill_raised,
      last_valid_reg && (last_row_reg == snap_row_reg[1]) && (last_tag_reg == snap_tag_reg[1]),
      last_words_reg, head_known && (head_row == snap_row_reg[1]) &&
      (head_tag == snap_tag_reg[1]), head_words, |snap_match, snap_queued, snap_raise_hit,
      create_words);

  assign head_known = head_valid_reg && !head_void && !(head_any && (head_words == ALL_WORDS));

  // Decide deferred evictions
  // The mask is looked up in the cycle the eviction would have reached D2, which keeps its commit
  // order among raises for the row. A reissue reaches D2 later and reads it there. When the line
  // was installed by a fill that has not raised its retire yet, the decision waits for that fill,
  // whose mask then replaces the snapshot. The fill lands before the eviction reissues, so it
  // raises its retire by then or in the reissue's own D2 cycle, which holds no op that can fail.
  // An older write to the row may land after the lookup, so its words are added until the
  // eviction reissues. A deferred read or write starts from no words in that cycle and collects
  // the writes that land before it reissues.
  reg [WQ_DEPTH-1:0] late_reg;
  reg [1:0] snap_evict_reg;
  reg [FILL_W-1:0] late_entry_reg[0:WQ_DEPTH-1];
  wire snap_fill_now;
  wire [7:0] snap_words;
  wire reissue_late;
  wire [7:0] reissue_words;

  assign snap_row = snap_row_reg[1];
  assign snap_tag = snap_tag_reg[1];
  assign snap_fill_now = snap_fill_hit && fill_raise && (fill_raise_entry == snap_fill_entry);
  assign snap_words = (snap_fill_now ? fill_raised : snap_found) | snap_applied;
  assign reissue_late = late_reg[reissue_idx] && fill_raise &&
      (late_entry_reg[reissue_idx] == fill_raise_entry);
  assign reissue_words = reissue_late ? fill_raised : defer_words_reg[reissue_idx];
  assign evict_words = (reissue_valid ? reissue_words : evict_found) | evict_applied;

  always @(posedge clk) begin
    if (!rst_n) snap_valid_reg <= 2'b00;
    else snap_valid_reg <= {snap_valid_reg[0], defer_valid};
  end

  always @(posedge clk) begin
    snap_evict_reg  <= {snap_evict_reg[0], defer_evict};
    snap_idx_reg[0] <= defer_idx;
    snap_row_reg[0] <= defer_row;
    snap_tag_reg[0] <= defer_tag;
    snap_idx_reg[1] <= snap_idx_reg[0];
    snap_row_reg[1] <= snap_row_reg[0];
    snap_tag_reg[1] <= snap_tag_reg[0];
    snap_row_low_reg <= snap_row_reg[0];
    snap_row_high_reg <= snap_row_reg[0];
    snap_tag_low_reg <= snap_tag_reg[0];
    snap_tag_high_reg <= snap_tag_reg[0];
  end

  // Settle waiting decisions when their fill raises its retire or has none to raise
  always @(posedge clk) begin
    if (!rst_n) late_reg <= {WQ_DEPTH{1'b0}};
    else begin
      for (i = 0; i < WQ_DEPTH; i = i + 1) begin
        if (snap_valid_reg[1] && (snap_idx_reg[1] == i[WQ_W-1:0]))
          late_reg[i] <= snap_evict_reg[1] && snap_fill_hit && !snap_fill_now &&
              !(fill_settle && (fill_settle_entry == snap_fill_entry));
        else if ((fill_raise && (late_entry_reg[i] == fill_raise_entry)) ||
                 (fill_settle && (late_entry_reg[i] == fill_settle_entry)))
          late_reg[i] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if (snap_valid_reg[1] && (snap_idx_reg[1] == i[WQ_W-1:0])) begin
        defer_words_reg[i] <= snap_evict_reg[1] ? snap_words : snap_applied;
        late_entry_reg[i]  <= snap_fill_entry;
      end else if (late_reg[i] && fill_raise && (late_entry_reg[i] == fill_raise_entry))
        defer_words_reg[i] <= fill_raised |
            ((apply_valid && apply_slots[i]) ? apply_words : 8'h00);
      else if (apply_valid && apply_slots[i])
        defer_words_reg[i] <= defer_words_reg[i] | apply_words;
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
  // The head is left alone, because it is offered to the tag pipe or already in flight. A head
  // whose retire writes the line back stays until that eviction has looked up its mask, two
  // cycles after the retire's T4.
  assign merge_sel = match_reg;
  assign push = raise_valid && (merge_sel == {DEPTH{1'b0}});
  assign head_waiting = wait_reg != 2'b00;
  assign pop = (done_valid && !done_retry && !done_wb) || wait_reg[1] ||
      (head_valid_reg && head_void && !inflight_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      head_reg <= {DEPTH_W{1'b0}};
      tail_reg <= {DEPTH_W{1'b0}};
      count_reg <= {(DEPTH_W + 1) {1'b0}};
      inflight_reg <= 1'b0;
      wait_reg <= 2'b00;
    end else begin
      valid_reg <= valid_next;
      if (push) tail_reg <= tail_reg + 1'b1;
      if (pop) head_reg <= succ_idx;
      count_reg <= count_reg + {{DEPTH_W{1'b0}}, push} - {{DEPTH_W{1'b0}}, pop};
      if ((done_valid && (done_retry || !done_wb)) || wait_reg[1]) inflight_reg <= 1'b0;
      else if (rt_valid && rt_ready) inflight_reg <= 1'b1;
      wait_reg <= {wait_reg[0], done_valid && !done_retry && done_wb};
    end
  end

  // Update entry fields
  // A push writes raise_entry whole. The head is never voided, because the tag pipe may hold it,
  // and a head that waits for its eviction is left as it is.
  assign raise_entry = {raise_any_reg, 1'b0, create_words, raise_row_reg, raise_tag_reg};
  assign place_filled = fill_valid && (fill_row == raise_row_reg);

  // Clear the popped head before the push, because a full queue that pops takes the push there
  always @* begin
    valid_next = valid_reg;
    if (pop) valid_next[head_reg] = 1'b0;
    if (push) valid_next[tail_reg] = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1)
      entry_next[i] = update_entry(
          {any_reg[i], void_reg[i], words_reg[i], row_reg[i], tag_reg[i]}, raise_entry,
          raise_known_reg, raise_words, raise_valid && merge_sel[i], push && tail_sel[i],
          write_match[i] ? apply_words : 8'h00,
          ((push && tail_sel[i]) ? place_filled : fill_match[i]) && !head_sel[i],
          ((push && tail_sel[i]) ? place_filled : fill_match[i]) && !(head_sel[i] && head_waiting),
          head_sel[i] && !head_waiting && raise_valid && raise_known_reg && head_same);
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1)
      {any_reg[i], void_reg[i], words_reg[i], row_reg[i], tag_reg[i]} <= entry_next[i];
  end

  // Keep a copy of the head entry
  // The outputs and the head's own tests read this copy, which keeps the select by head_reg off
  // the paths into the tag pipe. The copy takes the update of the entry that is head next cycle,
  // applied to that entry's registers, so the late terms pass through no select.
  assign succ_idx = head_reg + 1'b1;
  assign succ_entry = {any_reg[succ_idx], void_reg[succ_idx], words_reg[succ_idx],
      row_reg[succ_idx], tag_reg[succ_idx]};
  assign succ_place = push && (tail_reg == succ_idx);
  assign succ_filled = succ_place ? place_filled :
      (valid_reg[succ_idx] && fill_valid && (row_reg[succ_idx] == fill_row));
  assign head_any = head_entry_reg[FIELD_ANY];
  assign head_void = head_entry_reg[FIELD_VOID];
  assign head_words = head_entry_reg[FIELD_WORDS+:8];
  assign head_row = head_entry_reg[TAG_W+:ROW_W];
  assign head_tag = head_entry_reg[TAG_W-1:0];
  assign head_place = push && (tail_reg == head_reg);
  assign head_filled = head_place ? place_filled :
      (head_valid_reg && fill_valid && (head_row == fill_row));
  assign head_row_next = pop ? (succ_place ? raise_row_reg : row_reg[succ_idx]) :
      (head_place ? raise_row_reg : head_row);

  always @(posedge clk) begin
    if (!rst_n) head_valid_reg <= 1'b0;
    else if (pop) head_valid_reg <= valid_reg[succ_idx] || succ_place;
    else head_valid_reg <= head_valid_reg || head_place;
  end

  // Follow head_reg to entry 0 in reset
  always @(posedge clk) begin
    if (!rst_n) head_entry_reg <= entry_next[0];
    else if (pop)
      head_entry_reg <= update_entry(succ_entry, raise_entry, raise_known_reg, raise_words,
          raise_valid && merge_sel[succ_idx], succ_place,
          (valid_reg[succ_idx] && apply_valid && (apply_row == row_reg[succ_idx]) &&
          (apply_tag == tag_reg[succ_idx])) ? apply_words : 8'h00, succ_filled, succ_filled,
          1'b0);
    else
      head_entry_reg <= update_entry(head_entry_reg, raise_entry, raise_known_reg, raise_words,
          1'b0, head_place, head_valid_reg ? head_applied : 8'h00, 1'b0,
          head_filled && !head_waiting, !head_waiting && raise_valid && raise_known_reg && head_same);
  end

  // Count the raises still owed
  // An op that may raise takes a credit when it is accepted, and gives it back when it is decided
  // without a raise or when its raise reaches the queue. The room flag is formed from the next
  // count and credit, so it lags no event. A fill takes its credit at its capture, six cycles
  // after its grant, so MARGIN covers the six fills granted before the cycle that reads the flag,
  // and a fill grant and a hit or a scrub read in that cycle.
  reg [OWED_W-1:0] owed_reg;
  reg room_reg;
  reg scrub_room_reg;
  wire [OWED_W-1:0] owed_next;
  wire [DEPTH_W:0] count_next;
  wire [OWED_W:0] claimed_next;

  assign owed_next = owed_reg + {{(OWED_W - 1) {1'b0}}, take_op} +
      {{(OWED_W - 1) {1'b0}}, take_scrub} + {{(OWED_W - 1) {1'b0}}, take_fill} -
      {{(OWED_W - 1) {1'b0}}, free_op} - {{(OWED_W - 1) {1'b0}}, free_fill} -
      {{(OWED_W - 1) {1'b0}}, raise_reg};
  assign count_next = count_reg + {{DEPTH_W{1'b0}}, push} - {{DEPTH_W{1'b0}}, pop};
  assign claimed_next = {1'b0, owed_next} + {{(OWED_W - DEPTH_W) {1'b0}}, count_next};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {OWED_W{1'b0}};
      room_reg <= 1'b0;
      scrub_room_reg <= 1'b0;
    end else begin
      owed_reg <= owed_next;
      room_reg <= (claimed_next + MARGIN) <= DEPTH;
      scrub_room_reg <= (claimed_next + SCRUB_MARGIN) <= DEPTH;
    end
  end

  // Leave the scrubber one credit short of the room flag
  // A scrub read that took the last credit of the margin would clear the room and replay a hit in
  // the next cycle, so the scrubber starts only while one more credit than the margin is free.
  assign room = room_reg;
  assign scrub_room = scrub_room_reg;

  // Offer the head
  assign rt_valid = head_valid_reg && !head_void && !inflight_reg;
  assign rt_row   = head_row;
  assign rt_tag   = head_tag;
  assign rt_any   = head_any;
  assign throttle = (count_reg >= THROTTLE[DEPTH_W:0]);

endmodule
