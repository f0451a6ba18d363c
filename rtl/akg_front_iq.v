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
  // Entry: write, line, partition, allocating partition, stash, slot, halves, full halves
  localparam ENTRY_W = 1 + LINE_W + PART_W + PART_W + 1 + SLOT_W + 2 + 2;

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
  reg [ENTRY_W-1:0] offer_reg;
  reg room_reg;

  // Decode the pointers
  wire [QID_W-1:0] issue_idx = issue_reg[QID_W-1:0];
  wire full = (tail_reg[QID_W] != head_reg[QID_W]) && (tail_reg[QID_W-1:0] == head_reg[QID_W-1:0]);
  wire pending = (issue_reg != tail_reg);
  wire replay = tp_cmt_valid && tp_cmt_replay;
  wire commit = tp_cmt_valid && !tp_cmt_replay;

  assign enq_ready = !full;
  assign enq_qid = tail_reg[QID_W-1:0];

  wire [ENTRY_W-1:0] enq_entry = {
    enq_write, enq_line, enq_part, enq_alloc_part, enq_stash, enq_slot, enq_half, enq_half_full
  };

  // Offer the next op
  // A waiting op is offered from a register that holds the entry at the issue pointer, so the
  // tag pipe's set index does not wait for the queue's read mux. A new op is offered in the
  // cycle it arrives when nothing is waiting.
  wire [ENTRY_W-1:0] offer = pending ? offer_reg : enq_entry;

  assign fe_op_valid = !parked_reg && (pending || enq_valid);
  assign fe_op_qid = issue_idx;
  assign {fe_op_write, fe_op_line, fe_op_part, fe_op_alloc_part, fe_op_stash, fe_op_slot,
          fe_op_half, fe_op_half_full} = offer;
  assign fe_kill = kill_reg;

  wire taken = fe_op_valid && tp_op_ready;

  // Load the entry behind the issue pointer
  // The candidates for a replay, a take and a hold are read from registers and chosen last. An
  // entry that is enqueued in this cycle is taken from the enqueue port. A replay restarts at an
  // entry that is already written.
  wire [PTR_W-1:0] issue_inc = issue_reg + 1'b1;
  wire [QID_W-1:0] head_idx = head_reg[QID_W-1:0];
  wire [QID_W-1:0] inc_idx = issue_inc[QID_W-1:0];
  wire [ENTRY_W-1:0] replay_entry = {
    write_reg[head_idx],
    line_reg[head_idx],
    part_reg[head_idx],
    alloc_reg[head_idx],
    stash_reg[head_idx],
    slot_reg[head_idx],
    half_reg[head_idx],
    half_full_reg[head_idx]
  };
  wire [ENTRY_W-1:0] stored_entry = {
    write_reg[inc_idx],
    line_reg[inc_idx],
    part_reg[inc_idx],
    alloc_reg[inc_idx],
    stash_reg[inc_idx],
    slot_reg[inc_idx],
    half_reg[inc_idx],
    half_full_reg[inc_idx]
  };
  wire [ENTRY_W-1:0] next_entry = (enq_valid && (issue_inc == tail_reg)) ? enq_entry : stored_entry;
  wire [ENTRY_W-1:0] hold_entry = pending ? offer_reg : enq_entry;
  wire [ENTRY_W-1:0] offer_next = replay ? replay_entry : (taken ? next_entry : hold_entry);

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
    offer_reg <= offer_next;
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
