// Tag pipeline T3 decision
`include "akg_defs.vh"

module akg_tagpipe_decide #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter TAG_W = `AKG_LINE_W - SET_W,
    parameter ENTRY_W = TAG_W + 2,
    parameter WBUF_W = 4,
    parameter RECS = 3
) (
    input wire op_valid,
    input wire op_write,
    input wire [TAG_W-1:0] op_tag,
    input wire op_kill,
    input wire op_hazard,
    input wire flt_hit,
    input wire flt_ovf,
    input wire [WAYS*ENTRY_W-1:0] entry,
    input wire [WAYS*ENTRY_W-1:0] copy0,
    input wire [WAYS*ENTRY_W-1:0] copy1,
    input wire [WAYS-1:0] copy0_taken,
    input wire [WAYS-1:0] entry_ce,
    input wire [WAYS-1:0] entry_ue,
    input wire ms_hit,
    input wire ms_closed,
    input wire ms_full,
    input wire ms_has_read,
    input wire ms_noalloc,
    input wire [WAYS-1:0] ms_rsv,
    input wire wb_hit,
    input wire wb_fwd,
    input wire [WBUF_W-1:0] wb_idx,
    input wire [RECS-1:0] rec_same_set,
    input wire [RECS-1:0] rec_same_line,
    input wire [RECS-1:0] rec_line_hazard,
    input wire [WAYS-1:0] rec_rsv,
    input wire [RECS-1:0] rec_dirty_valid,
    input wire [RECS*WAY_W-1:0] rec_dirty_way,
    input wire [RECS-1:0] rec_fix_valid,
    input wire [RECS-1:0] rec_fix_inval,
    input wire [RECS*WAY_W-1:0] rec_fix_way,
    input wire [RECS-1:0] rec_wb_valid,
    input wire [RECS*WBUF_W-1:0] rec_wb_idx,
    input wire victim_valid,
    output wire [WAYS-1:0] rsv,
    output wire [WAYS-1:0] match,
    output wire out_kill,
    output wire out_replay,
    output wire out_hit,
    output wire out_fwd,
    output wire out_merge,
    output wire out_resp,
    output wire out_alloc,
    output wire out_noalloc,
    output wire out_wthru,
    output reg [WAY_W-1:0] hit_way,
    output reg [WAYS-1:0] way_valid,
    output reg [WAYS-1:0] way_dirty,
    output wire dirty_set,
    output wire hit_dirty,
    output wire fix_valid,
    output wire fix_inval,
    output wire [WAY_W-1:0] fix_way,
    output wire [ENTRY_W-1:0] fix_entry
);

  localparam DIRTY_BIT = ENTRY_W - 1;
  localparam VALID_BIT = ENTRY_W - 2;

  wire [WAYS-1:0] bypass_rsv;
  reg [WAYS-1:0] bypass_dirty;
  reg [WAYS-1:0] bypass_inval;
  reg [WAYS-1:0] bypass_written;
  reg [WAYS-1:0] tag_equal;
  reg [WAY_W-1:0] ue_way;
  reg [WAY_W-1:0] ce_way;
  wire [WAYS-1:0] raw_match;
  wire [WAYS-1:0] ce_live;
  wire [WAYS-1:0] ue_live;
  wire line_hazard;
  wire victim_hazard;
  wire front;
  wire blocked;
  wire flt_resp;
  wire lookup_done;
  wire ms_refuse;
  wire write_held;
  wire wb_write_hold;
  reg wb_reused;
  integer k;
  integer w;

  // Apply tag writes of older commits in the same set
  always @* begin
    bypass_dirty   = {WAYS{1'b0}};
    bypass_inval   = {WAYS{1'b0}};
    bypass_written = {WAYS{1'b0}};
    for (k = 0; k < RECS; k = k + 1) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (rec_same_set[k] && rec_dirty_valid[k] && (rec_dirty_way[k*WAY_W+:WAY_W] == w[WAY_W-1:0])) begin
          bypass_dirty[w]   = 1'b1;
          bypass_written[w] = 1'b1;
        end
        if (rec_same_set[k] && rec_fix_valid[k] && (rec_fix_way[k*WAY_W+:WAY_W] == w[WAY_W-1:0])) begin
          bypass_written[w] = 1'b1;
          if (rec_fix_inval[k]) bypass_inval[w] = 1'b1;
        end
      end
    end
  end

  assign bypass_rsv = rec_rsv;
  assign rsv = ms_rsv | bypass_rsv;

  // Compare tags of every way
  // Both corrected copies are compared and the copy is picked after the
  // compare, so the wide copy select stays off the path to the hit.
  always @* begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_valid[w] = entry[w*ENTRY_W+VALID_BIT] && !bypass_inval[w] &&
          !(entry_ue[w] && !bypass_written[w]);
      way_dirty[w] = entry[w*ENTRY_W+DIRTY_BIT] || bypass_dirty[w];
      tag_equal[w] = copy0_taken[w] ? (copy0[w*ENTRY_W+:TAG_W] == op_tag) :
          (copy1[w*ENTRY_W+:TAG_W] == op_tag);
    end
  end

  assign raw_match = tag_equal & way_valid;
  assign match = raw_match & ~rsv;

  // Errors outside reserved ways
  assign ce_live = entry_ce & ~bypass_written & ~rsv;
  assign ue_live = entry_ue & ~bypass_written & ~rsv;

  // Encode the hit way and the first bad ways
  always @* begin
    hit_way = {WAY_W{1'b0}};
    ue_way  = {WAY_W{1'b0}};
    ce_way  = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (match[w]) hit_way = w[WAY_W-1:0];
      if (ue_live[w]) ue_way = w[WAY_W-1:0];
      if (ce_live[w]) ce_way = w[WAY_W-1:0];
    end
  end

  // Catch a forward entry reallocated since the CAM
  always @* begin
    wb_reused = 1'b0;
    for (k = 0; k < RECS; k = k + 1)
    if (rec_wb_valid[k] && (rec_wb_idx[k*WBUF_W+:WBUF_W] == wb_idx)) wb_reused = 1'b1;
  end

  // Find hazards against older commits
  assign line_hazard = |(rec_same_line & rec_line_hazard);
  assign victim_hazard = |(raw_match & bypass_rsv);

  // Pick the outcome
  // A line in the failed-line table is answered SLVERR, and so is every miss
  // while the table has overflowed. Neither touches the tags or the buffers.
  // A clean line can stay in the array beside its own clean's write-back
  // entry. A read hits it, but a write replays until the entry frees, so the
  // line is never dirty in a way while an older copy waits for memory.
  assign front = op_valid;
  assign out_kill = front && op_kill;
  assign blocked = op_hazard || line_hazard || victim_hazard;
  assign flt_resp = front && !op_kill && !blocked && (flt_hit || (flt_ovf && !(|match)));
  assign write_held = wb_hit && op_write;
  assign wb_write_hold = write_held && (|match);
  assign out_hit = front && !op_kill && !blocked && !flt_hit && (|match) && !write_held;
  assign lookup_done = front && !op_kill && !blocked && !flt_hit && !flt_ovf && !(|match);
  assign out_fwd = lookup_done && wb_hit && !op_write && wb_fwd && !wb_reused;
  assign ms_refuse = ms_closed || ms_full || (op_write && (ms_has_read || ms_noalloc));
  assign out_merge = lookup_done && !wb_hit && ms_hit && !ms_refuse;
  assign out_resp = flt_resp || (lookup_done && !wb_hit && !ms_hit && (|ue_live));
  assign out_alloc = lookup_done && !wb_hit && !ms_hit && !(|ue_live) && victim_valid;
  assign out_noalloc = lookup_done && !wb_hit && !ms_hit && !(|ue_live) && !victim_valid &&
      !op_write;
  assign out_wthru = lookup_done && !wb_hit && !ms_hit && !(|ue_live) && !victim_valid && op_write;
  assign out_replay = front && !op_kill && (blocked || (!flt_hit && wb_write_hold) ||
      (lookup_done && wb_hit && !out_fwd) || (lookup_done && !wb_hit && ms_hit && ms_refuse));

  // Set the dirty bit of a clean write hit
  assign hit_dirty = |(match & way_dirty);
  assign dirty_set = out_hit && op_write && !hit_dirty;

  // Invalidate a way with both copies bad, else repair one copy
  assign fix_valid = (out_hit || out_fwd || out_merge || (out_resp && !flt_resp) || out_alloc ||
                      out_noalloc || out_wthru) && ((|ue_live) || (|ce_live));
  assign fix_inval = |ue_live;
  assign fix_way = (|ue_live) ? ue_way : ce_way;
  assign fix_entry = (|ue_live) ? {ENTRY_W{1'b0}} :
      {way_dirty[ce_way], way_valid[ce_way], entry[ce_way*ENTRY_W+:TAG_W]};

endmodule
