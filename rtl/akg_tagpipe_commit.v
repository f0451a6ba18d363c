// Tag pipeline commit stage
`include "akg_defs.vh"

module akg_tagpipe_commit #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS),
    parameter TAG_W  = `AKG_LINE_W - SET_W,
    parameter ENTRY_W = TAG_W + 2,
    parameter RECS   = 3,
    parameter OP_W   = `AKG_QID_W + 2 * `AKG_PART_W + `AKG_SLOT_W + MSHR_W + WAY_W + `AKG_LINE_W + 9
) (
    input wire clk,
    input wire rst_n,
    input wire cancel,
    input wire t3_front,
    input wire t3_fill,
    input wire [OP_W-1:0] t3_op,
    input wire d_kill,
    input wire d_replay,
    input wire d_hit,
    input wire d_fwd,
    input wire d_merge,
    input wire d_resp,
    input wire d_alloc,
    input wire d_noalloc,
    input wire d_wthru,
    input wire [WAY_W-1:0] d_hit_way,
    input wire d_dirty_set,
    input wire d_hit_dirty,
    input wire d_fix_valid,
    input wire d_fix_inval,
    input wire [WAY_W-1:0] d_fix_way,
    input wire [ENTRY_W-1:0] d_fix_entry,
    input wire rp_t3_err,
    input wire rp_t3_victim_dirty,
    input wire [WAY_W-1:0] rp_t3_victim_way,
    input wire grant_fill,
    input wire fill_meets_t3,
    input wire [WAYS-1:0] t3_way_valid,
    input wire [WAYS*ENTRY_W-1:0] t3_entry,
    input wire [MSHR_W-1:0] t3_ms_idx,
    input wire [WBUF_W-1:0] t3_wb_idx,
    input wire t4_sys,
    input wire sys_may_wback,
    input wire sys_tag_write,
    input wire sys_wback,
    input wire [TAG_W-1:0] sys_wback_tag,
    input wire [WAY_W-1:0] sys_tag_way,
    input wire fill_soon,
    input wire ms_free_valid,
    input wire [MSHR_W-1:0] ms_free_idx,
    input wire wb_free_valid,
    input wire [WBUF_W-1:0] wb_free_idx,
    input wire wb_claim,
    input wire dt_rt_room,
    input wire ms_cmt_promote,
    input wire flt_drop_valid,
    input wire [`AKG_ADDR_W-1:0] flt_drop_addr,
    output reg t4_front,
    output reg t4_fill,
    output reg [OP_W-1:0] t4_op,
    output reg t4_hit,
    output reg t4_alloc,
    output reg [WAY_W-1:0] t4_hit_way,
    output reg [WAY_W-1:0] t4_victim_way,
    output reg [WAYS-1:0] t4_victim_sel,
    output reg [WAYS*TAG_W-1:0] t4_way_tag,
    output reg t4_dirty_set,
    output reg t4_fix_valid,
    output reg [WAY_W-1:0] t4_fix_way,
    output reg [ENTRY_W-1:0] t4_fix_entry,
    output wire t4_commit,
    output wire t4_replay_any,
    output reg [`AKG_LINE_W-1:0] h1_line,
    output reg h1_rsv_valid,
    output reg [WAY_W-1:0] h1_rsv_way,
    output reg h1_fill,
    output reg [WAY_W-1:0] h1_fill_way,
    output reg h2_fill,
    output reg h1_sys_write,
    output reg h2_sys_write,
    output wire [RECS-1:0] rec_line_hazard,
    output wire [RECS-1:0] rec_dirty_valid,
    output wire [RECS*WAY_W-1:0] rec_dirty_way,
    output wire [RECS-1:0] rec_fix_valid,
    output wire [RECS-1:0] rec_fix_inval,
    output wire [RECS*WAY_W-1:0] rec_fix_way,
    output wire [RECS-1:0] rec_wb_valid,
    output wire [RECS*WBUF_W-1:0] rec_wb_idx,
    output wire tp_cmt_valid,
    output wire [`AKG_QID_W-1:0] tp_cmt_qid,
    output wire tp_cmt_replay,
    output wire tp_cmt_park,
    output wire tp_ms_alloc_valid,
    output wire [MSHR_W-1:0] tp_ms_alloc_idx,
    output wire [`AKG_LINE_W-1:0] tp_ms_alloc_line,
    output wire [WAY_W-1:0] tp_ms_alloc_way,
    output wire tp_ms_alloc_noalloc,
    output wire tp_ms_alloc_fetch,
    output wire tp_ms_alloc_write,
    output wire [`AKG_SLOT_W-1:0] tp_ms_alloc_slot,
    output wire tp_ms_merge_valid,
    output wire [MSHR_W-1:0] tp_ms_merge_idx,
    output wire tp_ms_merge_write,
    output wire [`AKG_SLOT_W-1:0] tp_ms_merge_slot,
    output wire tp_wb_alloc_valid,
    output wire [WBUF_W-1:0] tp_wb_alloc_idx,
    output wire [`AKG_LINE_W-1:0] tp_wb_alloc_line,
    output wire tp_wb_alloc_wthru,
    output wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot,
    output wire tp_dop_valid,
    output wire tp_dop_cmt_valid,
    output wire [`AKG_DOP_W-1:0] tp_dop_kind,
    output wire [SET_W-1:0] tp_dop_set,
    output wire [WAY_W-1:0] tp_dop_way,
    output wire [`AKG_SLOT_W-1:0] tp_dop_slot,
    output wire tp_dop_write,
    output wire [1:0] tp_dop_half,
    output wire [1:0] tp_dop_half_full,
    output wire [1:0] tp_dop_resp,
    output wire [MSHR_W-1:0] tp_dop_mshr,
    output wire [WBUF_W-1:0] tp_dop_wbuf,
    output wire tp_dop_noalloc,
    output wire [TAG_W-1:0] tp_dop_tag,
    output wire tp_dop_dirty,
    output wire tp_tag_lost_valid,
    output wire [WAY_W-1:0] tp_tag_lost_way,
    output wire tp_fill_cmt_valid,
    output wire [MSHR_W-1:0] tp_fill_cmt_idx,
    output wire tp_rp_upd_valid,
    output wire tp_rp_upd_promote,
    output wire [WAY_W-1:0] tp_rp_upd_way,
    output wire tp_rp_upd_alloc,
    output wire tp_evt_valid,
    output wire [`AKG_PART_W-1:0] tp_evt_part,
    output wire tp_evt_hit,
    output wire tp_evt_evict,
    output wire tp_evt_wback,
    output wire tp_tag_err_valid,
    output wire [`AKG_ERR_W-1:0] tp_tag_err_code,
    output wire [`AKG_ADDR_W-1:0] tp_tag_err_addr,
    output wire tp_state_err_valid,
    output wire [`AKG_ERR_W-1:0] tp_state_err_code,
    output wire [`AKG_ADDR_W-1:0] tp_state_err_addr,
    output wire tp_flt_err_valid,
    output wire [`AKG_ERR_W-1:0] tp_flt_err_code,
    output wire [`AKG_ADDR_W-1:0] tp_flt_err_addr
);

  localparam LINE_W = `AKG_LINE_W;
  `include "akg_tagpipe_op.vh"

  // T4 plan
  reg t4_fill_hazard;
  reg t4_kill;
  reg t4_replay;
  reg t4_fwd;
  reg t4_merge;
  reg t4_resp;
  reg t4_noalloc;
  reg t4_wthru;
  reg [WAY_W-1:0] t4_update_way;
  reg [WAYS-1:0] t4_way_valid;
  reg t4_victim_dirty;
  reg [MSHR_W-1:0] t4_ms_idx;
  reg [WBUF_W-1:0] t4_wb_idx;
  reg t4_fix_inval;
  reg t4_state_err;
  reg t4_fill_ok;
  reg t4_clear;
  reg t4_need_mshr;
  integer v;

  // T4 commit
  wire [LINE_W-1:0] t4_line;
  wire [SET_W-1:0] t4_set;
  wire t4_write;
  wire [TAG_W-1:0] t4_victim_tag;
  wire t4_victim_line_valid;
  wire need_mshr;
  wire need_wbuf;
  wire no_mshr;
  wire no_wbuf;
  reg t4_hit_dirty;
  wire no_room;
  wire t4_dirty_write;
  wire t4_done;
  wire t4_fill_promote;

  // Commit history of the two previous cycles
  reg h1_line_hazard;
  reg h1_dirty_valid;
  reg [WAY_W-1:0] h1_dirty_way;
  reg h1_fix_valid;
  reg h1_fix_inval;
  reg [WAY_W-1:0] h1_fix_way;
  reg h1_wb_valid;
  reg [WBUF_W-1:0] h1_wb_idx;
  reg h2_line_hazard;
  reg h2_dirty_valid;
  reg [WAY_W-1:0] h2_dirty_way;
  reg h2_fix_valid;
  reg h2_fix_inval;
  reg [WAY_W-1:0] h2_fix_way;
  reg h2_wb_valid;
  reg [WBUF_W-1:0] h2_wb_idx;

  // Return a set and way in error log form
  function [`AKG_ADDR_W-1:0] set_way_addr;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    begin
      set_way_addr = {`AKG_ADDR_W{1'b0}};
      set_way_addr[6+:SET_W] = set;
      set_way_addr[6+SET_W+:WAY_W] = way;
    end
  endfunction

  // Register the T4 plan
  always @(posedge clk) begin
    if (!rst_n) begin
      t4_front       <= 1'b0;
      t4_fill        <= 1'b0;
      t4_kill        <= 1'b0;
      t4_replay      <= 1'b0;
      t4_hit         <= 1'b0;
      t4_fwd         <= 1'b0;
      t4_merge       <= 1'b0;
      t4_resp        <= 1'b0;
      t4_alloc       <= 1'b0;
      t4_noalloc     <= 1'b0;
      t4_wthru       <= 1'b0;
      t4_dirty_set   <= 1'b0;
      t4_fix_valid   <= 1'b0;
      t4_state_err   <= 1'b0;
      t4_fill_hazard <= 1'b0;
      t4_fill_ok     <= 1'b0;
      t4_clear       <= 1'b0;
      t4_need_mshr   <= 1'b0;
    end else begin
      t4_front       <= t3_front && !cancel;
      t4_fill        <= t3_fill;
      t4_kill        <= d_kill && !cancel;
      t4_replay      <= d_replay && !cancel;
      t4_hit         <= d_hit && !cancel;
      t4_fwd         <= d_fwd && !cancel;
      t4_merge       <= d_merge && !cancel;
      t4_resp        <= d_resp && !cancel;
      t4_alloc       <= d_alloc && !cancel;
      t4_noalloc     <= d_noalloc && !cancel;
      t4_wthru       <= d_wthru && !cancel;
      t4_dirty_set   <= d_dirty_set && !cancel;
      t4_fix_valid   <= d_fix_valid && !cancel;
      t4_state_err   <= rp_t3_err && ((t3_front && !cancel) || t3_fill);
      t4_fill_hazard <= grant_fill && fill_meets_t3;
      t4_fill_ok     <= t3_fill && !t3_op[P_FRESP+1] && !t3_op[P_FNOAL];
      t4_clear       <= t3_front && !cancel && !d_kill && !d_replay && !(grant_fill && fill_meets_t3);
      t4_need_mshr   <= (d_alloc || d_noalloc) && !cancel;
    end
  end

  always @(posedge clk) begin
    t4_op                <= t3_op;
    t4_hit_way           <= d_hit_way;
    t4_hit_dirty         <= d_hit_dirty;
    t4_victim_way        <= rp_t3_victim_way;
    t4_victim_sel        <= {{(WAYS - 1) {1'b0}}, 1'b1} << rp_t3_victim_way;
    t4_way_valid         <= t3_way_valid;
    t4_victim_dirty      <= rp_t3_victim_dirty;
    t4_ms_idx            <= t3_ms_idx;
    t4_wb_idx            <= t3_wb_idx;
    t4_fix_inval         <= d_fix_inval;
    t4_fix_way           <= d_fix_way;
    t4_fix_entry         <= d_fix_entry;
  end

  // Pick the replacement update way a stage early
  // The replacement unit forwards the T4 update into the T3 victim choice,
  // so the way is taken from a register rather than from a mux on t4_fill.
  always @(posedge clk) begin
    t4_update_way <= t3_fill ? t3_op[P_FWAY+:WAY_W] : d_hit_way;
  end

  // Carry every way's tag and pick the victim's at T4
  // The victim way arrives late in T3 from the replacement unit, which
  // returns the victim's dirty flag beside it. The valid flag only reaches
  // the event counters and is picked from a register.
  always @(posedge clk) begin
    for (v = 0; v < WAYS; v = v + 1) t4_way_tag[v*TAG_W+:TAG_W] <= t3_entry[v*ENTRY_W+:TAG_W];
  end

  assign t4_line = t4_op[P_LINE+:LINE_W];
  assign t4_victim_tag = t4_way_tag[t4_victim_way*TAG_W+:TAG_W];
  assign t4_victim_line_valid = |(t4_victim_sel & t4_way_valid);

  // Check resources that free up to the commit cycle
  assign t4_set = t4_line[SET_W-1:0];
  assign t4_write = t4_op[P_WRITE];
  assign need_mshr = t4_need_mshr;
  assign need_wbuf = (t4_alloc && t4_victim_dirty) || t4_wthru;
  assign no_mshr = need_mshr && !ms_free_valid;
  assign no_wbuf = need_wbuf && (!wb_free_valid || wb_claim);
  assign no_room = t4_hit && !dt_rt_room;
  assign t4_dirty_write = t4_dirty_set && dt_rt_room;

  assign t4_replay_any = t4_front && !t4_kill &&
      (t4_replay || t4_fill_hazard || no_mshr || no_wbuf || no_room);

  // Commit on the T3 outcome and the resource checks
  // The commit reaches the MSHR and the replacement unit's T3 forward, so
  // everything but the free MSHR, write-back and retire room checks is
  // folded into t4_clear at T3. A hit replays while akg_data has no room
  // for the retire it may raise.
  assign t4_commit = t4_clear && !no_mshr && !no_wbuf && !no_room;
  assign t4_done = t4_commit || t4_fill;

  // Report the commit to the front
  assign tp_cmt_valid = t4_front;
  assign tp_cmt_qid = t4_op[P_QID+:`AKG_QID_W];
  assign tp_cmt_replay = t4_replay_any;
  assign tp_cmt_park = t4_replay_any && !t4_replay && !t4_fill_hazard && no_mshr && !fill_soon;

  // Allocate or merge an MSHR
  assign tp_ms_alloc_valid = t4_commit && need_mshr;
  assign tp_ms_alloc_idx = ms_free_idx;
  assign tp_ms_alloc_line = t4_line;
  assign tp_ms_alloc_way = t4_victim_way;
  assign tp_ms_alloc_noalloc = t4_noalloc;
  assign tp_ms_alloc_fetch = !(t4_write && (t4_op[P_HFULL+:2] == 2'b11));
  assign tp_ms_alloc_write = t4_write;
  assign tp_ms_alloc_slot = t4_op[P_SLOT+:`AKG_SLOT_W];
  assign tp_ms_merge_valid = t4_commit && t4_merge;
  assign tp_ms_merge_idx = t4_ms_idx;
  assign tp_ms_merge_write = t4_write;
  assign tp_ms_merge_slot = t4_op[P_SLOT+:`AKG_SLOT_W];

  // Allocate a write-back entry
  assign tp_wb_alloc_valid = (t4_commit && need_wbuf) || sys_wback;
  assign tp_wb_alloc_idx = wb_free_idx;
  assign tp_wb_alloc_line = t4_wthru ? t4_line : {t4_sys ? sys_wback_tag : t4_victim_tag, t4_set};
  assign tp_wb_alloc_wthru = t4_wthru;
  assign tp_wb_alloc_slot = t4_op[P_SLOT+:`AKG_SLOT_W];

  // Copy the fill flag for the data op's kind and way
  // The flag fans out widely, and the kind and way reach akg_data's queue match, so they select by
  // a copy of their own. It has no reset, because both count only beside a valid data op.
  reg t4_fill_copy;

  always @(posedge clk) t4_fill_copy <= t3_fill;

  // Issue the data op
  // The op of a fill or a front commit is also offered without the system op's late write-back
  // decision, which only a system op at T4 can add.
  assign tp_dop_cmt_valid = t4_fill ||
      (t4_commit && (t4_hit || t4_fwd || t4_resp || t4_wthru || (t4_alloc && t4_victim_dirty)));
  assign tp_dop_valid = tp_dop_cmt_valid || sys_wback;
  assign tp_dop_kind = t4_fill_copy ? `AKG_DOP_FILL :
      t4_hit ? (t4_write ? `AKG_DOP_WRITE : `AKG_DOP_READ) :
      t4_fwd ? `AKG_DOP_FWD :
      t4_resp ? `AKG_DOP_RESP :
      t4_wthru ? `AKG_DOP_WTHRU : `AKG_DOP_EVICT;
  assign tp_dop_set = t4_set;
  assign tp_dop_way = t4_fill_copy ? t4_op[P_FWAY+:WAY_W] : t4_sys ? sys_tag_way :
      t4_hit ? t4_hit_way : t4_victim_way;
  assign tp_dop_slot = t4_op[P_SLOT+:`AKG_SLOT_W];
  assign tp_dop_write = t4_write;
  assign tp_dop_half = t4_op[P_HALF+:2];
  assign tp_dop_half_full = t4_op[P_HFULL+:2];
  assign tp_dop_resp = t4_fill ? t4_op[P_FRESP+:2] : t4_resp ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
  assign tp_dop_mshr = t4_op[P_MIDX+:MSHR_W];
  assign tp_dop_wbuf = t4_fwd ? t4_wb_idx : wb_free_idx;
  assign tp_dop_noalloc = t4_op[P_FNOAL];
  assign tp_dop_tag = t4_sys ? sys_wback_tag : (t4_alloc ? t4_victim_tag : t4_line[LINE_W-1:SET_W]);
  assign tp_dop_dirty = t4_hit_dirty;

  // Flag a way invalidated for losing both tag copies
  // The write goes to the array whether or not the op then commits.
  assign tp_tag_lost_valid = t4_fix_valid && t4_fix_inval;
  assign tp_tag_lost_way = t4_fix_way;

  // Commit the fill
  assign tp_fill_cmt_valid = t4_fill;
  assign tp_fill_cmt_idx = t4_op[P_MIDX+:MSHR_W];

  // Write the replacement state back
  assign t4_fill_promote = t4_fill_ok && ms_cmt_promote;
  assign tp_rp_upd_valid = t4_done;
  assign tp_rp_upd_promote = (t4_commit && t4_hit) || t4_fill_promote;
  assign tp_rp_upd_way = t4_update_way;
  assign tp_rp_upd_alloc = t4_commit && t4_alloc;

  // Remember the two previous commits for the T3 bypass
  always @(posedge clk) begin
    if (!rst_n) begin
      h1_line_hazard <= 1'b0;
      h1_rsv_valid   <= 1'b0;
      h1_dirty_valid <= 1'b0;
      h1_fix_valid   <= 1'b0;
      h2_line_hazard <= 1'b0;
      h2_dirty_valid <= 1'b0;
      h2_fix_valid   <= 1'b0;
      h1_wb_valid    <= 1'b0;
      h2_wb_valid    <= 1'b0;
      h1_fill        <= 1'b0;
      h2_fill        <= 1'b0;
      h1_sys_write   <= 1'b0;
      h2_sys_write   <= 1'b0;
    end else begin
      h1_line_hazard <= t4_commit && (t4_alloc || t4_noalloc || t4_merge || t4_wthru);
      h1_rsv_valid   <= t4_commit && t4_alloc;
      h1_dirty_valid <= t4_dirty_write;
      h1_fix_valid   <= t4_fix_valid;
      h2_line_hazard <= h1_line_hazard;
      h2_dirty_valid <= h1_dirty_valid;
      h2_fix_valid   <= h1_fix_valid;
      h1_wb_valid    <= tp_wb_alloc_valid;
      h2_wb_valid    <= h1_wb_valid;
      h1_fill        <= t4_fill && !t4_op[P_FNOAL];
      h2_fill        <= h1_fill;
      h1_sys_write   <= sys_tag_write;
      h2_sys_write   <= h1_sys_write;
    end
  end

  always @(posedge clk) begin
    h1_line      <= t4_line;
    h1_rsv_way   <= t4_victim_way;
    h1_dirty_way <= t4_hit_way;
    h1_fix_inval <= t4_fix_inval;
    h1_fix_way   <= t4_fix_way;
    h1_fill_way  <= t4_op[P_FWAY+:WAY_W];
    h2_dirty_way <= h1_dirty_way;
    h2_fix_inval <= h1_fix_inval;
    h2_fix_way   <= h1_fix_way;
    h1_wb_idx    <= wb_free_idx;
    h2_wb_idx    <= h1_wb_idx;
  end
  // Gather the three older commits, youngest first
  assign rec_line_hazard = {
    h2_line_hazard, h1_line_hazard, t4_front && (t4_alloc || t4_noalloc || t4_merge || t4_wthru)
  };
  assign rec_dirty_valid = {h2_dirty_valid, h1_dirty_valid, t4_dirty_write};
  assign rec_dirty_way = {h2_dirty_way, h1_dirty_way, t4_hit_way};
  assign rec_fix_valid = {h2_fix_valid, h1_fix_valid, t4_fix_valid};
  assign rec_fix_inval = {h2_fix_inval, h1_fix_inval, t4_fix_inval};
  assign rec_fix_way = {h2_fix_way, h1_fix_way, t4_fix_way};
  assign rec_wb_valid = {h2_wb_valid, h1_wb_valid, (t4_front && need_wbuf) || (t4_sys && sys_may_wback)};
  assign rec_wb_idx = {h2_wb_idx, h1_wb_idx, wb_free_idx};

  // Report counter and error events
  akg_tagpipe_events u_events (
      .clk               (clk),
      .rst_n             (rst_n),
      .access_valid      (t4_commit),
      .access_hit        (t4_hit),
      .access_evict      (t4_alloc && t4_victim_line_valid),
      .access_wback      (t4_alloc && t4_victim_dirty),
      .access_part       (t4_op[P_PART+:`AKG_PART_W]),
      .tag_err_valid     (t4_fix_valid),
      .tag_err_code      (t4_fix_inval ? `AKG_ERR_TAG_UE : `AKG_ERR_TAG_CE),
      .tag_err_addr      (set_way_addr(t4_set, t4_fix_way)),
      .state_err_valid   (t4_state_err && t4_done),
      .state_err_addr    (set_way_addr(t4_set, {WAY_W{1'b0}})),
      .flt_err_valid     (flt_drop_valid),
      .flt_err_addr      (flt_drop_addr),
      .tp_evt_valid      (tp_evt_valid),
      .tp_evt_part       (tp_evt_part),
      .tp_evt_hit        (tp_evt_hit),
      .tp_evt_evict      (tp_evt_evict),
      .tp_evt_wback      (tp_evt_wback),
      .tp_tag_err_valid  (tp_tag_err_valid),
      .tp_tag_err_code   (tp_tag_err_code),
      .tp_tag_err_addr   (tp_tag_err_addr),
      .tp_state_err_valid(tp_state_err_valid),
      .tp_state_err_code (tp_state_err_code),
      .tp_state_err_addr (tp_state_err_addr),
      .tp_flt_err_valid  (tp_flt_err_valid),
      .tp_flt_err_code   (tp_flt_err_code),
      .tp_flt_err_addr   (tp_flt_err_addr)
  );

endmodule
