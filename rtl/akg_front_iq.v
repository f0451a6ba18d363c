// Line op issue queue
`include "akg_defs.vh"

module akg_front_iq (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   enq_valid,
    input  wire                   enq_write,
    input  wire [`AKG_LINE_W-1:0] enq_line,
    input  wire [`AKG_PART_W-1:0] enq_part,
    input  wire [`AKG_PART_W-1:0] enq_alloc_part,
    input  wire                   enq_stash,
    input  wire [`AKG_SLOT_W-1:0] enq_slot,
    input  wire [            1:0] enq_half,
    input  wire [            1:0] enq_half_full,
    output wire                   enq_ready,
    output wire [ `AKG_QID_W-1:0] enq_qid,
    input  wire                   kill_valid,
    input  wire [ `AKG_QID_W-1:0] kill_qid,
    output wire                   fe_op_valid,
    output wire [ `AKG_QID_W-1:0] fe_op_qid,
    output wire                   fe_op_write,
    output wire [`AKG_LINE_W-1:0] fe_op_line,
    output wire [`AKG_PART_W-1:0] fe_op_part,
    output wire [`AKG_PART_W-1:0] fe_op_alloc_part,
    output wire                   fe_op_stash,
    output wire [`AKG_SLOT_W-1:0] fe_op_slot,
    output wire [            1:0] fe_op_half,
    output wire [            1:0] fe_op_half_full,
    output wire [`AKG_QDEPTH-1:0] fe_kill,
    input  wire                   tp_op_ready,
    input  wire                   tp_cmt_valid,
    input  wire [ `AKG_QID_W-1:0] tp_cmt_qid,
    input  wire                   tp_cmt_replay,
    input  wire                   tp_cmt_park,
    input  wire                   tp_unpark,
    output wire                   cmt_valid,
    output wire                   cmt_write,
    output wire                   cmt_killed,
    output wire [`AKG_SLOT_W-1:0] cmt_slot
);

  localparam QID_W = `AKG_QID_W;
  localparam DEPTH = `AKG_QDEPTH;
  localparam PTR_W = QID_W + 1;
  localparam LINE_W = `AKG_LINE_W;
  localparam PART_W = `AKG_PART_W;
  localparam SLOT_W = `AKG_SLOT_W;
  // Low line bits held in the index register, enough for the 2,048 sets of the large build
  localparam INDEX_W = 11;

  reg write_reg[0:DEPTH-1];
  reg [LINE_W-1:0] line_reg[0:DEPTH-1];
  reg [PART_W-1:0] part_reg[0:DEPTH-1];
  reg [PART_W-1:0] alloc_reg[0:DEPTH-1];
  reg stash_reg[0:DEPTH-1];
  reg [SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [1:0] half_reg[0:DEPTH-1];
  reg [1:0] half_full_reg[0:DEPTH-1];
  reg [DEPTH-1:0] kill_reg;

  reg [PTR_W-1:0] head_reg;
  reg [PTR_W-1:0] issue_reg;
  reg [PTR_W-1:0] tail_reg;
  reg parked_reg;
  reg [INDEX_W-1:0] index_reg;
  reg room_reg;

  // Decode the pointers
  wire [QID_W-1:0] issue_idx = issue_reg[QID_W-1:0];
  wire full = (tail_reg[QID_W] != head_reg[QID_W]) && (tail_reg[QID_W-1:0] == head_reg[QID_W-1:0]);
  wire pending = (issue_reg != tail_reg);
  wire replay = tp_cmt_valid && tp_cmt_replay;
  wire commit = tp_cmt_valid && !tp_cmt_replay;

  assign enq_ready = !full;
  assign enq_qid = tail_reg[QID_W-1:0];

  // Offer the next op
  // Only the set index is offered from a register, because it addresses the tag RAMs in the cycle
  // it is offered. The other fields are read from the entry at the issue pointer and go into a
  // register in the tag pipe. A new op is offered in the cycle it arrives when nothing is waiting.
  wire [QID_W-1:0] head_idx = head_reg[QID_W-1:0];

  assign fe_op_valid = !parked_reg && (pending || enq_valid);
  assign fe_op_qid = issue_idx;
  assign fe_op_write = pending ? write_reg[issue_idx] : enq_write;
  assign fe_op_line[LINE_W-1:INDEX_W] = pending ? line_reg[issue_idx][LINE_W-1:INDEX_W] :
      enq_line[LINE_W-1:INDEX_W];
  assign fe_op_line[INDEX_W-1:0] = pending ? index_reg : enq_line[INDEX_W-1:0];
  assign fe_op_part = pending ? part_reg[issue_idx] : enq_part;
  assign fe_op_alloc_part = pending ? alloc_reg[issue_idx] : enq_alloc_part;
  assign fe_op_stash = pending ? stash_reg[issue_idx] : enq_stash;
  assign fe_op_slot = pending ? slot_reg[issue_idx] : enq_slot;
  assign fe_op_half = pending ? half_reg[issue_idx] : enq_half;
  assign fe_op_half_full = pending ? half_full_reg[issue_idx] : enq_half_full;
  assign fe_kill = kill_reg;

  wire taken = fe_op_valid && tp_op_ready;

  // Load the index behind the issue pointer
  // The tag pipe's ready comes late, so it makes the last choice, between a take and a hold that
  // are both worked out without it. A replay restarts at an entry that is already written, and an
  // entry enqueued in this cycle is taken from the enqueue port. The enqueue grant is left out of
  // these choices, because it is late too and the index is not read when nothing is waiting.
  wire [PTR_W-1:0] issue_inc = issue_reg + 1'b1;
  wire [QID_W-1:0] inc_idx = issue_inc[QID_W-1:0];
  wire [INDEX_W-1:0] replay_index = line_reg[head_idx][INDEX_W-1:0];
  wire [INDEX_W-1:0] stored_index = line_reg[inc_idx][INDEX_W-1:0];
  wire [INDEX_W-1:0] next_index = (issue_inc == tail_reg) ? enq_line[INDEX_W-1:0] : stored_index;
  wire [INDEX_W-1:0] hold_index = pending ? index_reg : enq_line[INDEX_W-1:0];
  wire [INDEX_W-1:0] index_held = replay ? replay_index : hold_index;
  wire [INDEX_W-1:0] index_taken = replay ? replay_index : (parked_reg ? hold_index : next_index);
  wire [INDEX_W-1:0] index_next = tp_op_ready ? index_taken : index_held;

  // Report commits
  assign cmt_valid  = commit;
  assign cmt_write  = write_reg[tp_cmt_qid];
  assign cmt_killed = kill_reg[tp_cmt_qid];
  assign cmt_slot   = slot_reg[tp_cmt_qid];

  // Move the pointers
  // Issue restarts at the head on a replay, which always names the oldest uncommitted entry.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {PTR_W{1'b0}};
      issue_reg  <= {PTR_W{1'b0}};
      tail_reg   <= {PTR_W{1'b0}};
      parked_reg <= 1'b0;
    end else begin
      if (enq_valid) tail_reg <= tail_reg + 1'b1;
      if (commit) head_reg <= head_reg + 1'b1;
      if (replay) issue_reg <= head_reg;
      else if (taken) issue_reg <= issue_inc;
      if (replay && tp_cmt_park && !tp_unpark) parked_reg <= 1'b1;
      else if (tp_unpark) parked_reg <= 1'b0;
    end
  end

  // Mark killed entries
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_reg <= {DEPTH{1'b0}};
    end else begin
      if (enq_valid) kill_reg[enq_qid] <= 1'b0;
      if (kill_valid) kill_reg[kill_qid] <= 1'b1;
    end
  end

  // Keep a copy of the room flag for the entry writes
  // It is a register of its own, so the enables of every entry do not load the full flag on the
  // enqueue grant's path.
  wire [PTR_W-1:0] tail_next = enq_valid ? (tail_reg + 1'b1) : tail_reg;
  wire [PTR_W-1:0] head_next = commit ? (head_reg + 1'b1) : head_reg;
  wire full_next = (tail_next[QID_W] != head_next[QID_W])
      && (tail_next[QID_W-1:0] == head_next[QID_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= !full_next;
    end
  end

  // Store entries
  // The tail entry is written in every cycle with room, granted or not, because nothing reads it
  // before it is enqueued. That keeps the enqueue grant off the enables of every entry.
  always @(posedge clk) begin
    index_reg <= index_next;
    if (room_reg) begin
      write_reg[enq_qid] <= enq_write;
      line_reg[enq_qid] <= enq_line;
      part_reg[enq_qid] <= enq_part;
      alloc_reg[enq_qid] <= enq_alloc_part;
      stash_reg[enq_qid] <= enq_stash;
      slot_reg[enq_qid] <= enq_slot;
      half_reg[enq_qid] <= enq_half;
      half_full_reg[enq_qid] <= enq_half_full;
    end
  end

endmodule
