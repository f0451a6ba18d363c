// Miss status holding registers
`include "akg_defs.vh"

module akg_mshr #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WAY_W  = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,
    input wire tp_t1_valid,
    input wire [`AKG_LINE_W-1:0] tp_t1_line,
    output wire ms_t2_hit,
    output wire [MSHR_W-1:0] ms_t2_idx,
    output wire ms_t2_closed,
    output wire ms_t2_full,
    output wire ms_t2_has_read,
    output wire ms_t2_noalloc,
    output wire [WAYS-1:0] ms_t2_rsv,
    output wire ms_free_valid,
    output wire [MSHR_W-1:0] ms_free_idx,
    input wire tp_ms_alloc_valid,
    input wire [MSHR_W-1:0] tp_ms_alloc_idx,
    input wire [`AKG_LINE_W-1:0] tp_ms_alloc_line,
    input wire [WAY_W-1:0] tp_ms_alloc_way,
    input wire tp_ms_alloc_noalloc,
    input wire tp_ms_alloc_fetch,
    input wire tp_ms_alloc_write,
    input wire [`AKG_SLOT_W-1:0] tp_ms_alloc_slot,
    input wire tp_ms_merge_valid,
    input wire [MSHR_W-1:0] tp_ms_merge_idx,
    input wire tp_ms_merge_write,
    input wire [`AKG_SLOT_W-1:0] tp_ms_merge_slot,
    output wire ms_fill_valid,
    output wire [MSHR_W-1:0] ms_fill_idx,
    output wire [`AKG_LINE_W-1:0] ms_fill_line,
    output wire [WAY_W-1:0] ms_fill_way,
    output wire ms_fill_dirty,
    output wire [1:0] ms_fill_resp,
    output wire ms_fill_noalloc,
    input wire tp_fill_grant,
    input wire tp_fill_cmt_valid,
    // The committing entry is followed from its grant, so the index only reaches the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire ms_cmt_promote,
    output wire [2:0] ms_cmt_ntgt,
    output wire ms_dt_fill_valid,
    output wire [2:0] ms_dt_fill_ntgt,
    output wire [3:0] ms_dt_fill_tgt_write,
    output wire [4*`AKG_SLOT_W-1:0] ms_dt_fill_tgt_slot,
    output wire [1:0] ms_dt_fill_resp,
    output wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data,
    output wire [7:0] ms_dt_fill_ue,
    output wire ms_dt_fill_nofetch,
    output wire ms_fetch_valid,
    output wire [MSHR_W-1:0] ms_fetch_idx,
    output wire ms_fetch_taken,
    output wire [`AKG_LINE_W-1:0] ms_fetch_taken_line,
    output wire [`AKG_LINE_W-1:0] ms_fetch_kept_line,
    input wire wb_fetch_ready,
    input wire wb_ms_r_valid,
    input wire [MSHR_W-1:0] wb_ms_r_idx,
    input wire wb_ms_r_last,
    input wire [`AKG_BEAT_W-1:0] wb_ms_r_data,
    input wire [1:0] wb_ms_r_resp,
    output wire ms_err_valid,
    output wire [`AKG_ERR_W-1:0] ms_err_code,
    output wire [`AKG_ADDR_W-1:0] ms_err_addr
);

  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam TGTS = 4;
  localparam NTGT_W = 3;
  localparam HALF_WORDS = `AKG_BEAT_W / 64;
  localparam HALF_ROW_W = HALF_WORDS * 72;
  localparam [3:0] RAM_ID = 4'd4;

  // Copy the reset
  // Every entry flag takes its reset from these registers rather than from the slice's port, whose
  // input delay and fan-out left too little of the cycle. The unit therefore enters and leaves
  // reset a cycle after the port, and the outputs that start work elsewhere are held low while
  // the copy is low, so no neighbour acts on state that has not been reset yet.
  // The copy is split so that no register drives every reset. The first bit holds the outputs and
  // resets the unit's own control, the second resets both queues, and each further bit resets the
  // flags of eight entries. The bits are marked keep, because synthesis would otherwise join them
  // with each other and with equal registers of other units.
  localparam GROUP_ENTRIES = 8;
  localparam RESET_COPIES = 2 + (MSHRS + GROUP_ENTRIES - 1) / GROUP_ENTRIES;

  (* keep *) reg [RESET_COPIES-1:0] reset_n_reg;
  wire unit_reset_n = reset_n_reg[0];
  wire queue_reset_n = reset_n_reg[1];

  always @(posedge clk) reset_n_reg <= {RESET_COPIES{rst_n}};

  // Entry state
  reg     [      MSHRS-1:0] valid_reg;
  reg     [      MSHRS-1:0] valid_next;
  reg     [      MSHRS-1:0] noalloc_reg;
  reg     [      MSHRS-1:0] fetch_reg;
  reg     [      MSHRS-1:0] fetched_reg;
  reg     [      MSHRS-1:0] closed_reg;
  reg     [      MSHRS-1:0] dirty_reg;
  reg     [      MSHRS-1:0] has_read_reg;
  reg     [      MSHRS-1:0] promote_reg;
  reg     [`AKG_LINE_W-1:0] line_reg          [0:MSHRS-1];
  reg     [      WAY_W-1:0] way_reg           [0:MSHRS-1];
  reg     [     NTGT_W-1:0] ntgt_reg          [0:MSHRS-1];
  reg     [       TGTS-1:0] tgt_write_reg     [0:MSHRS-1];
  reg     [TGTS*SLOT_W-1:0] tgt_slot_reg      [0:MSHRS-1];
  reg     [            1:0] resp_reg          [0:MSHRS-1];

  // Free entry
  reg                       free_valid_reg;
  reg     [     MSHR_W-1:0] free_idx_reg;
  reg     [     MSHR_W-1:0] free_idx_next;

  // Lookup results
  reg                       t2_hit_reg;
  reg     [     MSHR_W-1:0] t2_idx_reg;
  reg                       t2_closed_reg;
  reg                       t2_full_reg;
  reg                       t2_has_read_reg;
  reg                       t2_noalloc_reg;
  reg     [       WAYS-1:0] t2_rsv_reg;
  reg     [      MSHRS-1:0] cam_hit;
  reg     [     MSHR_W-1:0] cam_idx;
  reg                       cam_closed;
  reg                       cam_full;
  reg                       cam_has_read;
  reg                       cam_noalloc;
  reg     [       WAYS-1:0] cam_rsv;

  // Fill descriptor pipeline
  reg                       fill_d1_valid_reg;
  reg     [     NTGT_W-1:0] fill_d1_ntgt_reg;
  reg     [       TGTS-1:0] fill_d1_write_reg;
  reg     [TGTS*SLOT_W-1:0] fill_d1_slot_reg;
  reg     [            1:0] fill_d1_resp_reg;
  reg     [     MSHR_W-1:0] fill_d1_idx_reg;
  reg                       fill_d1_check_reg;
  reg                       fill_d1_nofetch_reg;
  reg                       fill_d2_valid_reg;
  reg     [     NTGT_W-1:0] fill_d2_ntgt_reg;
  reg     [       TGTS-1:0] fill_d2_write_reg;
  reg     [TGTS*SLOT_W-1:0] fill_d2_slot_reg;
  reg     [            1:0] fill_d2_resp_reg;
  reg     [     MSHR_W-1:0] fill_d2_idx_reg;
  reg                       fill_d2_check_reg;
  reg                       fill_d2_nofetch_reg;

  wire    [     MSHR_W-1:0] fetch_head_idx;
  wire                      fetch_out_valid;
  wire                      fill_out_valid;
  wire                      fetch_head_valid;
  wire                      fetch_load;
  wire                      fetch_alloc_out;
  wire                      fetch_load_alloc;
  wire                      fetch_idle_alloc;
  wire    [`AKG_LINE_W-1:0] fetch_load_old;
  wire    [`AKG_LINE_W-1:0] fetch_idle_old;
  wire    [`AKG_LINE_W-1:0] fetch_load_line;
  wire    [`AKG_LINE_W-1:0] fetch_idle_line;
  wire    [`AKG_LINE_W-1:0] fetch_line;
  reg     [`AKG_LINE_W-1:0] fetch_taken_line_reg;
  reg     [`AKG_LINE_W-1:0] fetch_kept_line_reg;
  reg                       fetch_taken_reg;
  wire                      unused_load;
  wire    [     MSHR_W-1:0] fill_head_idx;
  wire                      fill_head_valid;
  wire                      fill_load;
  reg     [`AKG_LINE_W-1:0] fill_fetched_line;
  reg     [      WAY_W-1:0] fill_fetched_way;
  wire                      fill_load_head;
  wire                      fill_load_fetched;
  wire                      fill_alloc_out;
  wire                      fill_take_alloc;
  wire    [`AKG_LINE_W-1:0] fill_old_line;
  wire    [      WAY_W-1:0] fill_old_way;
  wire    [`AKG_LINE_W-1:0] fill_kept_line;
  wire    [      WAY_W-1:0] fill_kept_way;
  reg     [`AKG_LINE_W-1:0] fill_line_reg;
  reg     [      WAY_W-1:0] fill_way_reg;
  reg                       fill_fetched_dirty;
  reg                       fill_fetched_noalloc;
  reg     [            1:0] fill_fetched_resp;
  wire                      merge_dirty;
  wire                      merge_head;
  wire                      merge_fetched;
  wire                      beat_out;
  wire    [            1:0] fill_beat_resp;
  wire    [            1:0] fill_out_resp;
  wire                      fill_old_dirty;
  wire                      fill_old_noalloc;
  wire    [            1:0] fill_old_resp;
  wire                      fill_kept_dirty;
  wire                      fill_kept_noalloc;
  wire    [            1:0] fill_kept_resp;
  reg                       fill_dirty_reg;
  reg                       fill_noalloc_reg;
  reg     [            1:0] fill_resp_reg;
  wire                      r_first;
  wire                      r_last;
  wire                      r_error;
  wire                      fill_push_fetched;
  wire                      fill_push_direct;
  wire                      fetch_push;
  wire    [`AKG_BEAT_W-1:0] buffer_low;
  wire    [`AKG_BEAT_W-1:0] buffer_high;
  wire    [      SET_W-1:0] t1_set;
  wire    [      MSHRS-1:0] alloc_sel;
  wire    [      MSHRS-1:0] merge_sel;
  wire    [      MSHRS-1:0] beat_sel;
  wire    [      MSHRS-1:0] beat_entry;
  wire    [      MSHRS-1:0] grant_sel;
  integer                   i;

  // Decode beats
  assign r_first = wb_ms_r_valid && !wb_ms_r_last;
  assign r_last = wb_ms_r_valid && wb_ms_r_last;
  assign r_error = wb_ms_r_resp[1];
  assign fill_push_fetched = wb_ms_r_valid && wb_ms_r_last && fetch_reg[wb_ms_r_idx];
  assign fill_push_direct = tp_ms_alloc_valid && !tp_ms_alloc_fetch;
  assign fetch_push = tp_ms_alloc_valid && tp_ms_alloc_fetch;

  // Follow each granted fill to its commit
  // The tag pipeline commits a granted fill exactly four cycles after the grant, so the entry is
  // taken from this pipe rather than from the committing op's index, whose fan-out into every
  // entry's fields sat ahead of the replacement unit's T3 forward. The target count and promote
  // flag are read a cycle early, with a merge that commits in that cycle added.
  reg [MSHR_W-1:0] grant1_idx_reg;
  reg [MSHR_W-1:0] grant2_idx_reg;
  reg [MSHR_W-1:0] grant3_idx_reg;
  reg [MSHR_W-1:0] cmt_idx_reg;
  reg [NTGT_W-1:0] cmt_ntgt_reg;
  reg cmt_promote_reg;
  wire cmt_merge = tp_ms_merge_valid && tp_ms_merge_idx == grant3_idx_reg;

  always @(posedge clk) begin
    grant1_idx_reg  <= ms_fill_idx;
    grant2_idx_reg  <= grant1_idx_reg;
    grant3_idx_reg  <= grant2_idx_reg;
    cmt_idx_reg     <= grant3_idx_reg;
    cmt_ntgt_reg    <= ntgt_reg[grant3_idx_reg] + {{(NTGT_W - 1) {1'b0}}, cmt_merge};
    cmt_promote_reg <= promote_reg[grant3_idx_reg] || (cmt_merge && !tp_ms_merge_write);
  end

  // Select entries
  assign alloc_sel = {{(MSHRS - 1) {1'b0}}, tp_ms_alloc_valid} << tp_ms_alloc_idx;
  assign merge_sel = {{(MSHRS - 1) {1'b0}}, tp_ms_merge_valid} << tp_ms_merge_idx;
  assign beat_sel = {{(MSHRS - 1) {1'b0}}, wb_ms_r_valid} << wb_ms_r_idx;
  assign beat_entry = {{(MSHRS - 1) {1'b0}}, 1'b1} << wb_ms_r_idx;
  assign grant_sel = {{(MSHRS - 1) {1'b0}}, tp_fill_grant} << ms_fill_idx;

  // Update entry control state
  always @(*) begin
    valid_next = valid_reg;
    if (tp_fill_cmt_valid) valid_next[cmt_idx_reg] = 1'b0;
    if (tp_ms_alloc_valid) valid_next[tp_ms_alloc_idx] = 1'b1;
  end

  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (!reset_n_reg[2+i/GROUP_ENTRIES]) begin
        valid_reg[i]    <= 1'b0;
        noalloc_reg[i]  <= 1'b0;
        fetch_reg[i]    <= 1'b0;
        fetched_reg[i]  <= 1'b0;
        closed_reg[i]   <= 1'b0;
        dirty_reg[i]    <= 1'b0;
        has_read_reg[i] <= 1'b0;
        promote_reg[i]  <= 1'b0;
        ntgt_reg[i]     <= {NTGT_W{1'b0}};
        resp_reg[i]     <= `AKG_RESP_OKAY;
      end else begin
        valid_reg[i] <= valid_next[i];
        if (alloc_sel[i]) begin
          noalloc_reg[i]  <= tp_ms_alloc_noalloc;
          fetch_reg[i]    <= tp_ms_alloc_fetch;
          fetched_reg[i]  <= tp_ms_alloc_fetch;
          closed_reg[i]   <= 1'b0;
          dirty_reg[i]    <= tp_ms_alloc_write;
          has_read_reg[i] <= !tp_ms_alloc_write;
          promote_reg[i]  <= 1'b0;
          ntgt_reg[i]     <= 3'd1;
          resp_reg[i]     <= `AKG_RESP_OKAY;
        end
        if (merge_sel[i]) begin
          ntgt_reg[i] <= ntgt_reg[i] + 1'b1;
          if (tp_ms_merge_write) dirty_reg[i] <= 1'b1;
          else begin
            has_read_reg[i] <= 1'b1;
            promote_reg[i]  <= 1'b1;
          end
        end
        if (beat_sel[i]) begin
          if (wb_ms_r_last) fetch_reg[i] <= 1'b0;
          // Keep the worse code, ignoring EXOKAY
          if (r_error && wb_ms_r_resp > resp_reg[i]) resp_reg[i] <= wb_ms_r_resp;
        end
        if (grant_sel[i]) closed_reg[i] <= 1'b1;
      end
    end
  end

  // Record line, way and targets
  always @(posedge clk) begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      if (alloc_sel[i]) begin
        line_reg[i]                <= tp_ms_alloc_line;
        way_reg[i]                 <= tp_ms_alloc_way;
        tgt_write_reg[i]           <= {3'b000, tp_ms_alloc_write};
        tgt_slot_reg[i][0+:SLOT_W] <= tp_ms_alloc_slot;
      end
      if (merge_sel[i]) begin
        tgt_write_reg[i][ntgt_reg[i][1:0]] <= tp_ms_merge_write;
        tgt_slot_reg[i][ntgt_reg[i][1:0]*SLOT_W+:SLOT_W] <= tp_ms_merge_slot;
      end
    end
  end

  // Precompute the next free entry
  always @(*) begin
    free_idx_next = {MSHR_W{1'b0}};
    for (i = MSHRS - 1; i >= 0; i = i - 1) begin
      if (!valid_next[i]) free_idx_next = i[MSHR_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!unit_reset_n) begin
      free_valid_reg <= 1'b0;
      free_idx_reg   <= {MSHR_W{1'b0}};
    end else begin
      free_valid_reg <= !(&valid_next);
      free_idx_reg   <= free_idx_next;
    end
  end

  // Match the T1 line
  assign t1_set = tp_t1_line[SET_W-1:0];

  always @(*) begin
    cam_idx      = {MSHR_W{1'b0}};
    cam_closed   = 1'b0;
    cam_full     = 1'b0;
    cam_has_read = 1'b0;
    cam_noalloc  = 1'b0;
    cam_rsv      = {WAYS{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      cam_hit[i] = valid_reg[i] && (line_reg[i] == tp_t1_line);
      if (cam_hit[i]) begin
        cam_idx      = cam_idx | i[MSHR_W-1:0];
        cam_closed   = cam_closed | closed_reg[i];
        cam_full     = cam_full | ntgt_reg[i][2];
        cam_has_read = cam_has_read | has_read_reg[i];
        cam_noalloc  = cam_noalloc | noalloc_reg[i];
      end
      if (valid_reg[i] && !noalloc_reg[i] && line_reg[i][SET_W-1:0] == t1_set)
        cam_rsv[way_reg[i]] = 1'b1;
    end
  end

  // Clear the lookup results on the port reset as well, so that none shows while the unit's
  // reset copy is still high in the first reset cycle
  always @(posedge clk) begin
    if (!unit_reset_n || !rst_n) begin
      t2_hit_reg      <= 1'b0;
      t2_idx_reg      <= {MSHR_W{1'b0}};
      t2_closed_reg   <= 1'b0;
      t2_full_reg     <= 1'b0;
      t2_has_read_reg <= 1'b0;
      t2_noalloc_reg  <= 1'b0;
      t2_rsv_reg      <= {WAYS{1'b0}};
    end else begin
      t2_hit_reg      <= tp_t1_valid && (|cam_hit);
      t2_idx_reg      <= cam_idx;
      t2_closed_reg   <= cam_closed;
      t2_full_reg     <= cam_full;
      t2_has_read_reg <= cam_has_read;
      t2_noalloc_reg  <= cam_noalloc;
      t2_rsv_reg      <= tp_t1_valid ? cam_rsv : {WAYS{1'b0}};
    end
  end

  // Queue fetches in allocation order
  akg_mshr_queue #(
      .DEPTH(MSHRS),
      .WIDTH(MSHR_W)
  ) u_fetch_queue (
      .clk(clk),
      .rst_n(queue_reset_n),
      .push0_valid(fetch_push),
      .push0_data(tp_ms_alloc_idx),
      .push1_valid(1'b0),
      .push1_data({MSHR_W{1'b0}}),
      .out_valid(fetch_out_valid),
      .out_data(ms_fetch_idx),
      .out_ready(wb_fetch_ready),
      .head_data(fetch_head_idx),
      .head_valid(fetch_head_valid),
      .out_load(fetch_load)
  );

  // Register the fetch line
  // The line after a take and the line without one are both registered, and
  // the registered take picks between them. Without a take the output reloads
  // only when it is empty, which is known early. The write-back buffer
  // compares both candidates with its entries and applies the take after the
  // compares, because its ready answers in the same cycle.
  // The allocation valid arrives late from the tag pipeline, so it only
  // selects the allocated line at the end. The index compare and the other
  // choices are formed from registers alongside it.
  assign fetch_alloc_out = tp_ms_alloc_idx == ms_fetch_idx;
  assign fetch_load_alloc = !fetch_head_valid && (tp_ms_alloc_fetch || fetch_alloc_out);
  assign fetch_idle_alloc = fetch_out_valid ? fetch_alloc_out : fetch_load_alloc;
  assign fetch_load_old = fetch_head_valid ? line_reg[fetch_head_idx] : fetch_line;
  assign fetch_idle_old = fetch_out_valid ? fetch_line : fetch_load_old;
  assign fetch_load_line = (tp_ms_alloc_valid && fetch_load_alloc) ? tp_ms_alloc_line : fetch_load_old;
  assign fetch_idle_line = (tp_ms_alloc_valid && fetch_idle_alloc) ? tp_ms_alloc_line : fetch_idle_old;

  always @(posedge clk) begin
    if (!unit_reset_n) fetch_taken_reg <= 1'b0;
    else fetch_taken_reg <= wb_fetch_ready;
  end

  always @(posedge clk) begin
    fetch_taken_line_reg <= fetch_load_line;
    fetch_kept_line_reg  <= fetch_idle_line;
  end

  assign fetch_line = fetch_taken_reg ? fetch_taken_line_reg : fetch_kept_line_reg;
  assign ms_fetch_taken = fetch_taken_reg;
  assign ms_fetch_taken_line = fetch_taken_line_reg;
  assign ms_fetch_kept_line = fetch_kept_line_reg;

  // Leave out the queue's load, which the line registers replace
  assign unused_load = &{1'b0, fetch_load};

  // Queue complete entries for their fill
  // Any last beat pushes its entry, without its fetch flag, because reading
  // the flag through the read ID from the port would sit ahead of the head
  // select in the queue. Beats arrive only for fetching entries, which the
  // checker asserts on every beat.
  akg_mshr_queue #(
      .DEPTH(MSHRS),
      .WIDTH(MSHR_W)
  ) u_fill_queue (
      .clk(clk),
      .rst_n(queue_reset_n),
      .push0_valid(r_last),
      .push0_data(wb_ms_r_idx),
      .push1_valid(fill_push_direct),
      .push1_data(tp_ms_alloc_idx),
      .out_valid(fill_out_valid),
      .out_data(ms_fill_idx),
      .out_ready(tp_fill_grant),
      .head_data(fill_head_idx),
      .head_valid(fill_head_valid),
      .out_load(fill_load)
  );

  // Register the fill line and way
  // The tag pipeline compares the fill line with four ops and encodes it for
  // the tag RAMs in its grant cycle. An entry is rewritten only when it is
  // allocated. Queued and fetched entries are in use, so only the output
  // entry, once granted and freed, can be allocated again.
  // Read the fetched entry through a one-hot decode of the read ID, which
  // comes straight from the port. The beat valid is left out of the decode
  // and only selects at the end, because it arrives as late and fans out wide.
  always @(*) begin
    fill_fetched_line = {`AKG_LINE_W{1'b0}};
    fill_fetched_way  = {WAY_W{1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_fetched_line = fill_fetched_line | ({`AKG_LINE_W{beat_entry[i]}} & line_reg[i]);
      fill_fetched_way  = fill_fetched_way | ({WAY_W{beat_entry[i]}} & way_reg[i]);
    end
  end

  // The allocation valid and the fetched push both arrive late, so each
  // selects at the end and the other choices are formed from registers.
  // The fetched entry is chosen on any last beat, without its fetch flag,
  // because beats arrive only for fetching entries and reading the flag
  // through the read ID would delay the wide selects.
  assign fill_load_head = fill_load && fill_head_valid;
  assign fill_load_fetched = fill_load && !fill_head_valid && r_last;
  assign fill_alloc_out = tp_ms_alloc_idx == ms_fill_idx;
  assign fill_take_alloc = !fill_load_head && ((fill_load && !tp_ms_alloc_fetch) || fill_alloc_out);
  assign fill_old_line = fill_load_head ? line_reg[fill_head_idx] : fill_line_reg;
  assign fill_old_way = fill_load_head ? way_reg[fill_head_idx] : fill_way_reg;
  assign fill_kept_line = (tp_ms_alloc_valid && fill_take_alloc) ? tp_ms_alloc_line : fill_old_line;
  assign fill_kept_way = (tp_ms_alloc_valid && fill_take_alloc) ? tp_ms_alloc_way : fill_old_way;

  always @(posedge clk) begin
    fill_line_reg <= fill_load_fetched ? fill_fetched_line : fill_kept_line;
    fill_way_reg  <= fill_load_fetched ? fill_fetched_way : fill_kept_way;
  end

  // Register the fill flags and response
  // They reach the tag RAM write data in the grant cycle, so they follow the
  // output entry in registers like its line instead of being read through
  // its index. A merged write can set the dirty flag of a queued or fetched
  // entry, and a beat can raise the response of the stale output entry once
  // it is allocated again. The output entry needs no merge term, because only
  // entries allocated by a write take write merges and they are dirty already.
  always @(*) begin
    fill_fetched_dirty   = 1'b0;
    fill_fetched_noalloc = 1'b0;
    fill_fetched_resp    = `AKG_RESP_OKAY;
    for (i = 0; i < MSHRS; i = i + 1) begin
      fill_fetched_dirty   = fill_fetched_dirty | (beat_entry[i] & dirty_reg[i]);
      fill_fetched_noalloc = fill_fetched_noalloc | (beat_entry[i] & noalloc_reg[i]);
      fill_fetched_resp    = fill_fetched_resp | ({2{beat_entry[i]}} & resp_reg[i]);
    end
  end

  assign merge_dirty = tp_ms_merge_valid && tp_ms_merge_write;
  assign merge_head = merge_dirty && tp_ms_merge_idx == fill_head_idx;
  assign merge_fetched = merge_dirty && tp_ms_merge_idx == wb_ms_r_idx;
  assign beat_out = wb_ms_r_valid && wb_ms_r_idx == ms_fill_idx;
  assign fill_beat_resp = (r_error && wb_ms_r_resp > fill_fetched_resp) ? wb_ms_r_resp : fill_fetched_resp;
  assign fill_out_resp = (beat_out && r_error && wb_ms_r_resp > fill_resp_reg) ? wb_ms_r_resp : fill_resp_reg;
  assign fill_old_dirty = fill_load_head ? (dirty_reg[fill_head_idx] || merge_head) : fill_dirty_reg;
  assign fill_old_noalloc = fill_load_head ? noalloc_reg[fill_head_idx] : fill_noalloc_reg;
  assign fill_old_resp = fill_load_head ? resp_reg[fill_head_idx] : fill_out_resp;
  assign fill_kept_dirty = (tp_ms_alloc_valid && fill_take_alloc) ? tp_ms_alloc_write : fill_old_dirty;
  assign fill_kept_noalloc = (tp_ms_alloc_valid && fill_take_alloc) ? tp_ms_alloc_noalloc : fill_old_noalloc;
  assign fill_kept_resp = (tp_ms_alloc_valid && fill_take_alloc) ? `AKG_RESP_OKAY : fill_old_resp;

  always @(posedge clk) begin
    if (!unit_reset_n) begin
      fill_dirty_reg   <= 1'b0;
      fill_noalloc_reg <= 1'b0;
      fill_resp_reg    <= `AKG_RESP_OKAY;
    end else begin
      fill_dirty_reg   <= fill_load_fetched ? (fill_fetched_dirty || merge_fetched) : fill_kept_dirty;
      fill_noalloc_reg <= fill_load_fetched ? fill_fetched_noalloc : fill_kept_noalloc;
      fill_resp_reg    <= fill_load_fetched ? fill_beat_resp : fill_kept_resp;
    end
  end

  assign ms_fill_line    = fill_line_reg;
  assign ms_fill_way     = fill_way_reg;
  assign ms_fill_dirty   = fill_dirty_reg;
  assign ms_fill_resp    = fill_resp_reg;
  assign ms_fill_noalloc = fill_noalloc_reg;

  // Report the committing entry
  assign ms_cmt_promote  = cmt_promote_reg;
  assign ms_cmt_ntgt     = cmt_ntgt_reg;

  // Encode and register fetched beats
  // The beat is written one cycle late, so the encoder sits ahead of the register and not in
  // front of the RAM's write pins. Its fill commits at least four cycles after the last beat,
  // so the buffer read never meets that write.
  reg beat_low_reg;
  reg beat_high_reg;
  reg [MSHR_W-1:0] beat_idx_reg;
  reg [HALF_ROW_W-1:0] beat_row_reg;
  wire [HALF_ROW_W-1:0] beat_row;

  akg_data_row_enc #(
      .WORDS(HALF_WORDS)
  ) u_enc (
      .data(wb_ms_r_data),
      .row (beat_row)
  );

  always @(posedge clk) begin
    if (!unit_reset_n) begin
      beat_low_reg  <= 1'b0;
      beat_high_reg <= 1'b0;
    end else begin
      beat_low_reg  <= r_first;
      beat_high_reg <= fill_push_fetched;
    end
  end

  // Load the beat every cycle
  // The registered beat flags decide whether it is written, so the late beat
  // valid does not drive the enables of the whole row.
  always @(posedge clk) begin
    beat_idx_reg <= wb_ms_r_idx;
    beat_row_reg <= beat_row;
  end

  // Store fetched beats
  // The row of a committing fill is read in its commit cycle, so a later fetch into the
  // reused entry cannot overwrite it first. The check sits in the RAM's second cycle, in
  // place of its output register.
  wire [HALF_ROW_W-1:0] row_low;
  wire [HALF_ROW_W-1:0] row_high;
  wire [HALF_WORDS-1:0] single_low;
  wire [HALF_WORDS-1:0] single_high;
  wire [HALF_WORDS-1:0] double_low;
  wire [HALF_WORDS-1:0] double_high;

  akg_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_ROW_W),
      .READ_REG(0)
  ) u_buffer_low (
      .clk(clk),
      .rd_en(tp_fill_cmt_valid),
      .rd_addr(cmt_idx_reg),
      .rd_data(row_low),
      .wr_en(beat_low_reg),
      .wr_addr(beat_idx_reg),
      .wr_data(beat_row_reg)
  );

  akg_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(HALF_ROW_W),
      .READ_REG(0)
  ) u_buffer_high (
      .clk(clk),
      .rd_en(tp_fill_cmt_valid),
      .rd_addr(cmt_idx_reg),
      .rd_data(row_high),
      .wr_en(beat_high_reg),
      .wr_addr(beat_idx_reg),
      .wr_data(beat_row_reg)
  );

  akg_buf_dec #(
      .WORDS(HALF_WORDS)
  ) u_dec_low (
      .clk(clk),
      .load(fill_d1_valid_reg),
      .row(row_low),
      .data(buffer_low),
      .single_error(single_low),
      .double_error(double_low)
  );

  akg_buf_dec #(
      .WORDS(HALF_WORDS)
  ) u_dec_high (
      .clk(clk),
      .load(fill_d1_valid_reg),
      .row(row_high),
      .data(buffer_high),
      .single_error(single_high),
      .double_error(double_high)
  );

  // Carry the descriptor alongside the buffer read
  always @(posedge clk) begin
    if (!unit_reset_n) begin
      fill_d1_valid_reg <= 1'b0;
      fill_d2_valid_reg <= 1'b0;
    end else begin
      fill_d1_valid_reg <= tp_fill_cmt_valid;
      fill_d2_valid_reg <= fill_d1_valid_reg;
    end
  end

  always @(posedge clk) begin
    fill_d1_ntgt_reg  <= cmt_ntgt_reg;
    fill_d1_write_reg <= tgt_write_reg[cmt_idx_reg];
    fill_d1_slot_reg  <= tgt_slot_reg[cmt_idx_reg];
    fill_d1_resp_reg  <= resp_reg[cmt_idx_reg];
    fill_d1_idx_reg   <= cmt_idx_reg;
    fill_d1_check_reg <= fetched_reg[cmt_idx_reg] && resp_reg[cmt_idx_reg] == `AKG_RESP_OKAY;
    fill_d1_nofetch_reg <= !fetched_reg[cmt_idx_reg];
    fill_d2_ntgt_reg  <= fill_d1_ntgt_reg;
    fill_d2_write_reg <= fill_d1_write_reg;
    fill_d2_slot_reg  <= fill_d1_slot_reg;
    fill_d2_resp_reg  <= fill_d1_resp_reg;
    fill_d2_idx_reg   <= fill_d1_idx_reg;
    fill_d2_check_reg <= fill_d1_check_reg;
    fill_d2_nofetch_reg <= fill_d1_nofetch_reg;
  end

  // Check the line of a fetched fill
  // A line written whole by its first target was never fetched, and one answered with an
  // error is not used, so neither is checked.
  wire [2*HALF_WORDS-1:0] fill_checked = {(2 * HALF_WORDS) {fill_d2_check_reg}};
  wire [2*HALF_WORDS-1:0] fill_ue = {double_high, double_low} & fill_checked;
  wire [2*HALF_WORDS-1:0] fill_ce = {single_high, single_low} & fill_checked;

  // Report line buffer errors
  // A read with an uncorrectable word reports that class only.
  reg err_valid_reg;
  reg [`AKG_ERR_W-1:0] err_code_reg;
  reg [MSHR_W-1:0] err_row_reg;

  always @(posedge clk) begin
    if (!unit_reset_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= fill_d2_valid_reg && (|{fill_ue, fill_ce});
    end
  end

  always @(posedge clk) begin
    err_code_reg <= (|fill_ue) ? `AKG_ERR_MLB_UE : `AKG_ERR_BUF_CE;
    err_row_reg  <= fill_d2_idx_reg;
  end

  // Drive outputs
  assign ms_fetch_valid       = fetch_out_valid && unit_reset_n;
  assign ms_fill_valid        = fill_out_valid && unit_reset_n;
  assign ms_t2_hit            = t2_hit_reg;
  assign ms_t2_idx            = t2_idx_reg;
  assign ms_t2_closed         = t2_closed_reg;
  assign ms_t2_full           = t2_full_reg;
  assign ms_t2_has_read       = t2_has_read_reg;
  assign ms_t2_noalloc        = t2_noalloc_reg;
  assign ms_t2_rsv            = t2_rsv_reg;
  assign ms_free_valid        = free_valid_reg && unit_reset_n;
  assign ms_free_idx          = free_idx_reg;
  assign ms_dt_fill_valid     = fill_d2_valid_reg && unit_reset_n;
  assign ms_dt_fill_ntgt      = fill_d2_ntgt_reg;
  assign ms_dt_fill_tgt_write = fill_d2_write_reg;
  assign ms_dt_fill_tgt_slot  = fill_d2_slot_reg;
  assign ms_dt_fill_resp      = fill_d2_resp_reg;
  assign ms_dt_fill_data      = {buffer_high, buffer_low};
  assign ms_dt_fill_ue        = fill_ue;
  assign ms_dt_fill_nofetch   = fill_d2_nofetch_reg;
  assign ms_err_valid         = err_valid_reg && unit_reset_n;
  assign ms_err_code          = err_code_reg;
  assign ms_err_addr          = {
    {(`AKG_ADDR_W - 12) {1'b0}}, RAM_ID, {(8 - MSHR_W) {1'b0}}, err_row_reg
  };

endmodule
