// Retire queue credit proof harness
module akg_retire_formal #(
    parameter DEPTH = 16,
    parameter WQ_DEPTH = 4,
    parameter ROW_W = 2,
    parameter TAG_W = 2,
    parameter FILL_W = 2,
    parameter FILL_DELAY = 6,
    parameter MARGIN = 8
) (
    input wire clk,
    input wire take_op,
    input wire take_scrub,
    input wire grant_fill,
    input wire fill_credited,
    input wire resolve_raise,
    input wire resolve_free,
    input wire free_fill,
    input wire [ROW_W-1:0] fail_row,
    input wire [TAG_W-1:0] fail_tag,
    input wire fail_scrub,
    input wire fail_known,
    input wire [7:0] fail_words,
    input wire fail_fill,
    input wire [FILL_W-1:0] fail_fill_entry,
    input wire scrub_stale,
    input wire fill_valid,
    input wire [ROW_W-1:0] fill_row,
    input wire apply_valid,
    input wire [ROW_W-1:0] apply_row,
    input wire [ROW_W-1:0] apply_row_next,
    input wire [TAG_W-1:0] apply_tag,
    input wire [TAG_W-1:0] apply_tag_next,
    input wire [7:0] apply_words,
    input wire [WQ_DEPTH-1:0] apply_slots,
    input wire [ROW_W-1:0] evict_row,
    input wire [TAG_W-1:0] evict_tag,
    input wire defer_valid,
    input wire defer_evict,
    input wire [$clog2(WQ_DEPTH)-1:0] defer_idx,
    input wire [ROW_W-1:0] defer_row,
    input wire [TAG_W-1:0] defer_tag,
    input wire reissue_valid,
    input wire [$clog2(WQ_DEPTH)-1:0] reissue_idx,
    input wire snap_fill_hit,
    input wire [FILL_W-1:0] snap_fill_entry,
    input wire fill_settle,
    input wire [FILL_W-1:0] fill_settle_entry,
    input wire rt_ready,
    input wire done_retry,
    input wire done_wb
);

  localparam OWED_W = 6;

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // Follow the ops that hold a credit
  // The unit gives a credit to every op that may raise, and each such op raises or frees it
  // exactly once. A fill is granted at T0 and takes its credit at its capture, six cycles later.
  reg [OWED_W-1:0] pending_reg;
  reg [FILL_DELAY-1:0] fill_pipe_reg;
  reg [2:0] rt_pipe_reg;
  wire room;
  wire scrub_room;
  wire rt_valid;
  wire take_fill;
  wire fail_valid;
  wire free_op;
  wire done_valid;

  assign done_valid = rt_pipe_reg[2] && rst_n;
  assign take_fill = fill_pipe_reg[FILL_DELAY-1] && fill_credited;
  assign fail_valid = resolve_raise;
  assign free_op = resolve_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {OWED_W{1'b0}};
      fill_pipe_reg <= {FILL_DELAY{1'b0}};
      rt_pipe_reg <= 3'b000;
    end else begin
      pending_reg <= pending_reg + take_op + take_scrub + take_fill - fail_valid - free_op -
          free_fill;
      fill_pipe_reg <= {fill_pipe_reg[FILL_DELAY-2:0], grant_fill};
      rt_pipe_reg <= {rt_pipe_reg[1:0], rt_valid && rt_ready};
    end
  end

  // Keep the rules of the tag pipe and the data unit
  always @* begin
    if (rst_n) begin
      assume (!(take_op && take_scrub));
      if (take_op || grant_fill) assume (room);
      if (take_scrub) assume (scrub_room);
      assume (!(resolve_raise && resolve_free));
      assume (resolve_raise + resolve_free + free_fill <= pending_reg);
      if (rt_ready) assume (rt_valid);
      if (!done_valid) assume (!done_retry && !done_wb);
      if (done_retry) assume (!done_wb);
    end
  end

  wire [ROW_W-1:0] rt_row;
  wire [TAG_W-1:0] rt_tag;
  wire rt_any;
  wire [ROW_W-1:0] snap_row;
  wire [TAG_W-1:0] snap_tag;
  wire [7:0] evict_words;
  wire throttle;

  akg_data_retire #(
      .DEPTH(DEPTH),
      .WQ_DEPTH(WQ_DEPTH),
      .ROW_W(ROW_W),
      .TAG_W(TAG_W),
      .FILL_W(FILL_W),
      .MARGIN(MARGIN)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .fail_valid(fail_valid),
      .fail_row(fail_row),
      .fail_tag(fail_tag),
      .fail_scrub(fail_scrub),
      .fail_known(fail_known),
      .fail_words(fail_words),
      .fill_raise(fail_fill && fail_valid),
      .fill_raise_row(fail_row),
      .fill_raise_tag(fail_tag),
      .fill_raise_words(fail_words),
      .fill_raise_entry(fail_fill_entry),
      .scrub_stale(scrub_stale),
      .fill_valid(fill_valid),
      .fill_row(fill_row),
      .apply_valid(apply_valid),
      .apply_row(apply_row),
      .apply_row_next(apply_row_next),
      .apply_tag(apply_tag),
      .apply_tag_next(apply_tag_next),
      .apply_words(apply_words),
      .apply_slots(apply_slots),
      .evict_row(evict_row),
      .evict_tag(evict_tag),
      .evict_words(evict_words),
      .defer_valid(defer_valid),
      .defer_evict(defer_evict),
      .defer_idx(defer_idx),
      .defer_row(defer_row),
      .defer_tag(defer_tag),
      .reissue_valid(reissue_valid),
      .reissue_idx(reissue_idx),
      .snap_row(snap_row),
      .snap_tag(snap_tag),
      .snap_fill_hit(snap_fill_hit),
      .snap_fill_entry(snap_fill_entry),
      .fill_settle(fill_settle),
      .fill_settle_entry(fill_settle_entry),
      .take_op(take_op),
      .take_scrub(take_scrub),
      .take_fill(take_fill),
      .free_op(free_op),
      .free_fill(free_fill),
      .room(room),
      .scrub_room(scrub_room),
      .rt_valid(rt_valid),
      .rt_row(rt_row),
      .rt_tag(rt_tag),
      .rt_any(rt_any),
      .rt_ready(rt_ready),
      .done_valid(done_valid),
      .done_retry(done_retry),
      .done_wb(done_wb),
      .throttle(throttle)
  );

  // Prove that no raise finds the queue full
  // The count of queued retires, the credits and the fills on their way to a capture never
  // exceed the queue, which is the invariant the induction needs.
  wire [7:0] flight = fill_pipe_reg[0] + fill_pipe_reg[1] + fill_pipe_reg[2] + fill_pipe_reg[3] +
      fill_pipe_reg[4] + fill_pipe_reg[5];

  always @* begin
    if (rst_n) begin
      a_no_overflow : assert (!u_retire.push || (u_retire.count_reg < DEPTH) || u_retire.pop);
      a_pending : assert (32'(pending_reg) + 32'(u_retire.raise_reg) <= DEPTH);
      a_owed : assert (32'(u_retire.owed_reg) == 32'(pending_reg) + 32'(u_retire.raise_reg));
      a_claimed : assert (u_retire.count_reg + u_retire.owed_reg + flight <= DEPTH);
      a_count : assert (u_retire.count_reg == $countones(u_retire.valid_reg));
      a_room : assert (!u_retire.room_reg || (u_retire.count_reg + u_retire.owed_reg + MARGIN <= DEPTH));
      a_scrub_room : assert (!u_retire.scrub_room_reg ||
          (u_retire.count_reg + u_retire.owed_reg + MARGIN + 1 <= DEPTH));
      a_scrub_inside : assert (!u_retire.scrub_room_reg || u_retire.room_reg);
      a_tail : assert (u_retire.tail_reg == 4'(u_retire.head_reg + u_retire.count_reg));
      a_head : assert (u_retire.head_valid_reg == (u_retire.count_reg != 0));
      a_in_flight : assert ((rt_pipe_reg == 3'b000) || (u_retire.inflight_reg && !u_retire.head_waiting));
      a_one_flight : assert ($countones(rt_pipe_reg) <= 1);
      a_wait : assert (!u_retire.head_waiting || (u_retire.inflight_reg && (rt_pipe_reg == 3'b000) &&
          ($countones(u_retire.wait_reg) == 1) && u_retire.head_valid_reg));
    end
  end

  // Keep the valid entries between head and tail
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      always @* begin
        if (rst_n)
          a_valid : assert (u_retire.valid_reg[e] ==
              (5'(4'(e - u_retire.head_reg)) < u_retire.count_reg));
      end
    end
  endgenerate

endmodule
