// Tag pipeline lookup and system ops
`include "akg_defs.vh"

module akg_tagpipe_lookup #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter PARTS  = 4,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter GROUPS = WAYS / 4,
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS),
    parameter TAG_W  = `AKG_LINE_W - SET_W,
    parameter ENTRY_W = TAG_W + 2,
    parameter RECS   = 3,
    parameter OP_W   = `AKG_QID_W + 2 * `AKG_PART_W + `AKG_SLOT_W + MSHR_W + WAY_W + `AKG_LINE_W + 9
) (
    input wire clk,
    input wire rst_n,
    input wire [OP_W-1:0] t2_op,
    input wire [OP_W-1:0] t3_op,
    input wire t3_front,
    input wire t3_fill,
    input wire t3_sys,
    input wire t3_fill_hazard,
    input wire cancel,
    input wire grant_fill,
    input wire grant_step,
    input wire grant_retire,
    input wire fill_meets_t3,
    input wire [`AKG_QDEPTH-1:0] fe_kill,
    input wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire ms_t2_hit,
    input wire [MSHR_W-1:0] ms_t2_idx,
    input wire ms_t2_closed,
    input wire ms_t2_full,
    input wire ms_t2_has_read,
    input wire ms_t2_noalloc,
    input wire [WAYS-1:0] ms_t2_rsv,
    input wire wb_t2_hit,
    input wire [WBUF_W-1:0] wb_t2_idx,
    input wire wb_t2_fwd,
    input wire t2_flt_hit,
    input wire flt_ovf,
    input wire [WAYS*ENTRY_W-1:0] t3_entry,
    input wire [WAYS*ENTRY_W-1:0] t3_copy0,
    input wire [WAYS*ENTRY_W-1:0] t3_copy1,
    input wire [WAYS-1:0] t3_copy0_taken,
    input wire [WAYS-1:0] t3_ce,
    input wire [WAYS-1:0] t3_ue,
    input wire rp_t3_victim_valid,
    input wire [WAY_W-1:0] rp_t3_victim_way,
    input wire rp_t3_victim_dirty,
    input wire rp_t3_err,
    input wire rg_mt_valid,
    input wire [1:0] rg_mt_op,
    input wire [SET_W-1:0] rg_mt_set,
    input wire [WAYS-1:0] rg_mt_ways,
    input wire rg_mt_range,
    input wire [`AKG_LINE_W-1:0] rg_mt_lo,
    input wire [`AKG_LINE_W-1:0] rg_mt_hi,
    input wire rg_mt_wb_claim,
    input wire dt_rt_valid,
    input wire [WAY_W-1:0] dt_rt_way,
    input wire [TAG_W-1:0] dt_rt_tag,
    input wire dt_rt_any,
    input wire dt_rt_room,
    input wire fill_soon,
    input wire ms_free_valid,
    input wire [MSHR_W-1:0] ms_free_idx,
    input wire wb_free_valid,
    input wire [WBUF_W-1:0] wb_free_idx,
    input wire ms_cmt_promote,
    input wire flt_drop_valid,
    input wire [`AKG_ADDR_W-1:0] flt_drop_addr,
    output wire [GROUPS-1:0] tp_rp_t3_group_mask,
    output wire [WAYS-1:0] tp_rp_t3_rsv,
    output wire [WAYS-1:0] tp_rp_t3_dirty,
    output wire t4_sys,
    output wire sys_may_write,
    output wire sys_tag_write,
    output wire [WAY_W-1:0] sys_tag_way,
    output wire [ENTRY_W-1:0] sys_tag_entry,
    output wire t4_front,
    output wire t4_fill,
    output wire [OP_W-1:0] t4_op,
    output wire t4_hit,
    output wire [WAY_W-1:0] t4_hit_way,
    output wire t4_dirty_set,
    output wire t4_fix_valid,
    output wire [WAY_W-1:0] t4_fix_way,
    output wire [ENTRY_W-1:0] t4_fix_entry,
    output wire t4_commit,
    output wire t4_replay_any,
    output wire tp_mt_done_valid,
    output wire tp_mt_done_acted,
    output wire tp_mt_done_wback,
    output wire tp_mt_done_more,
    output wire tp_mt_done_wait_wb,
    output wire [WAY_W-1:0] tp_mt_done_way,
    output wire [MSHRS-1:0] tp_mt_done_ms,
    output wire tp_rt_done_valid,
    output wire tp_rt_done_retry,
    output wire tp_rt_done_acted,
    output wire tp_rt_done_wb,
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

  wire [LINE_W-1:0] t2_line;
  wire [LINE_W-1:0] t3_line;
  wire [LINE_W-1:0] t4_line;
  wire [RECS-1:0] t2_same_set;
  wire [RECS-1:0] t2_same_line;
  reg [WAYS-1:0] t2_old_rsv;
  reg [WAYS-1:0] t2_fill_free;
  wire [`AKG_PART_W-1:0] t2_alloc_part;

  // CAM results at T3
  reg [RECS-1:0] t3_same_set;
  reg [RECS-1:0] t3_same_line;
  reg t3_ms_hit;
  reg [MSHR_W-1:0] t3_ms_idx;
  reg t3_ms_closed;
  reg t3_ms_full;
  reg t3_ms_has_read;
  reg t3_ms_noalloc;
  reg [WAYS-1:0] t3_ms_rsv;
  reg t3_wb_hit;
  reg [WBUF_W-1:0] t3_wb_idx;
  reg t3_wb_fwd;
  reg t3_flt_hit;
  reg [PARTS-1:0] t3_part_sel;
  reg [GROUPS-1:0] t3_group_mask;
  reg [WAYS-1:0] t3_old_rsv;

  // Older commits from the commit stage
  wire t4_alloc;
  wire [WAY_W-1:0] t4_victim_way;
  wire [WAYS-1:0] t4_victim_sel;
  wire [WAYS*TAG_W-1:0] t4_way_tag;
  wire [LINE_W-1:0] h1_line;
  wire h1_rsv_valid;
  wire [WAY_W-1:0] h1_rsv_way;
  wire h1_fill;
  wire [WAY_W-1:0] h1_fill_way;
  wire h2_fill;
  wire h1_sys_write;
  wire h2_sys_write;
  wire [RECS-1:0] rec_line_hazard;
  wire [RECS-1:0] rec_dirty_valid;
  wire [RECS*WAY_W-1:0] rec_dirty_way;
  wire [RECS-1:0] rec_fix_valid;
  wire [RECS-1:0] rec_fix_inval;
  wire [RECS*WAY_W-1:0] rec_fix_way;
  wire [RECS-1:0] rec_wb_valid;
  wire [RECS*WBUF_W-1:0] rec_wb_idx;

  // T3 decision
  wire t3_kill;
  wire [WAYS-1:0] rec_rsv;
  wire [WAYS-1:0] t3_rsv;
  wire [WAYS-1:0] t3_way_valid;
  wire [WAYS-1:0] t3_way_dirty;
  wire [WAYS-1:0] t3_sys_rsv;
  wire t3_sys_hazard;
  wire t3_front_hazard;
  // The bound checker reads the match vector and the reserved ways a system op saw
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS-1:0] t3_match;
  wire [WAYS-1:0] t3_rsv_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  wire d_kill;
  wire d_replay;
  wire d_hit;
  wire d_fwd;
  wire d_merge;
  wire d_resp;
  wire d_alloc;
  wire d_noalloc;
  wire d_wthru;
  wire [WAY_W-1:0] d_hit_way;
  wire d_dirty_set;
  wire d_hit_dirty;
  wire d_fix_valid;
  wire d_fix_inval;
  wire [WAY_W-1:0] d_fix_way;
  wire [ENTRY_W-1:0] d_fix_entry;

  // System ops
  wire sys_may_wback;
  wire sys_wback;
  wire [TAG_W-1:0] sys_wback_tag;
  wire [MSHRS-1:0] step_wait_mask;
  wire step_busy;
  wire retire_claim;
  wire wb_claim;
  integer p;
  integer q;
  integer u;

  assign t2_line = t2_op[P_LINE+:LINE_W];
  assign t3_line = t3_op[P_LINE+:LINE_W];
  assign t4_line = t4_op[P_LINE+:LINE_W];

  // Compare the T2 op with the ops it will meet at T3
  assign t2_same_set[0] = t2_line[SET_W-1:0] == t3_line[SET_W-1:0];
  assign t2_same_set[1] = t2_line[SET_W-1:0] == t4_line[SET_W-1:0];
  assign t2_same_set[2] = t2_line[SET_W-1:0] == h1_line[SET_W-1:0];
  assign t2_same_line[0] = t2_line == t3_line;
  assign t2_same_line[1] = t2_line == t4_line;
  assign t2_same_line[2] = t2_line == h1_line;

  // Fold the reservations of the two previous commits a cycle early
  // These become the commits one and two cycles older than the op at T4 when
  // the T2 op reaches T3. The op at T4 adds its victim from a one-hot copy, so
  // the reserved-way mask reaches the victim choice two gates after registers.
  always @* begin
    for (u = 0; u < WAYS; u = u + 1) begin
      t2_old_rsv[u] = (t2_same_set[1] && t4_commit && t4_alloc && t4_victim_way == u[WAY_W-1:0]) ||
          (t2_same_set[2] && h1_rsv_valid && h1_rsv_way == u[WAY_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) t3_old_rsv <= {WAYS{1'b0}};
    else t3_old_rsv <= t2_old_rsv;
  end

  // Release the ways of fills that commit ahead of the op
  // The MSHR CAM still shows an entry whose fill commits in the three cycles
  // after the op's T1. While the op is at T2 those fills are at T3, at T4 or
  // one cycle past T4, so their ways are cleared from the CAM mask before the
  // T3 register and the victim choice gains no logic.
  always @* begin
    for (u = 0; u < WAYS; u = u + 1) begin
      t2_fill_free[u] =
          (t2_same_set[0] && t3_fill && !t3_op[P_FNOAL] && t3_op[P_FWAY+:WAY_W] == u[WAY_W-1:0]) ||
          (t2_same_set[1] && t4_fill && !t4_op[P_FNOAL] && t4_op[P_FWAY+:WAY_W] == u[WAY_W-1:0]) ||
          (t2_same_set[2] && h1_fill && h1_fill_way == u[WAY_W-1:0]);
    end
  end

  // Register the CAM results into T3
  always @(posedge clk) begin
    t3_same_set    <= t2_same_set;
    t3_same_line   <= t2_same_line;
    t3_ms_hit      <= ms_t2_hit;
    t3_ms_idx      <= ms_t2_idx;
    t3_ms_closed   <= ms_t2_closed;
    t3_ms_full     <= ms_t2_full;
    t3_ms_has_read <= ms_t2_has_read;
    t3_ms_noalloc  <= ms_t2_noalloc;
    t3_ms_rsv      <= ms_t2_rsv & ~t2_fill_free;
    t3_wb_hit      <= wb_t2_hit;
    t3_wb_idx      <= wb_t2_idx;
    t3_wb_fwd      <= wb_t2_fwd;
    t3_flt_hit     <= t2_flt_hit;
  end

  // Decode the allocating partition a stage ahead
  // Only the partition is decoded early. The mask itself is read in T3, so a
  // mask write reaches the victim choice in the same cycle as before.
  assign t2_alloc_part = t2_op[P_STASH] ? t2_op[P_APART+:`AKG_PART_W] : t2_op[P_PART+:`AKG_PART_W];

  always @(posedge clk) begin
    for (q = 0; q < PARTS; q = q + 1) t3_part_sel[q] <= t2_alloc_part == q[`AKG_PART_W-1:0];
  end

  // Select the group mask of the allocating partition
  always @* begin
    t3_group_mask = {GROUPS{1'b0}};
    for (p = 0; p < PARTS; p = p + 1)
    if (t3_part_sel[p]) t3_group_mask = t3_group_mask | rg_gmask[p*GROUPS+:GROUPS];
  end

  assign tp_rp_t3_group_mask = t3_group_mask;
  assign tp_rp_t3_rsv = t3_rsv;
  assign tp_rp_t3_dirty = t3_way_valid & t3_way_dirty;
  assign t3_kill = fe_kill[t3_op[P_QID+:`AKG_QID_W]];


  // Add the T4 victim to the older reservations
  assign rec_rsv = t3_old_rsv | ({WAYS{t3_same_set[0] && t4_front && t4_alloc}} & t4_victim_sel);

  // Replay a front op behind a system op's tag write in its set
  // The write at T4 waits on a free write-back entry, which is too late to
  // bypass, and system ops are rare, so the op goes round again rather than
  // adding their writes to the bypass of every lookup.
  assign t3_sys_hazard = |(t3_same_set & {h2_sys_write, h1_sys_write, t4_sys});
  assign t3_front_hazard = t3_fill_hazard || (grant_fill && fill_meets_t3) || t3_sys_hazard;

  akg_tagpipe_decide #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .TAG_W (TAG_W),
      .WBUF_W(WBUF_W),
      .RECS  (RECS)
  ) u_decide (
      .op_valid         (t3_front),
      .op_write         (t3_op[P_WRITE]),
      .op_tag           (t3_line[LINE_W-1:SET_W]),
      .op_kill          (t3_kill),
      .op_hazard        (t3_front_hazard),
      .flt_hit          (t3_flt_hit),
      .flt_ovf          (flt_ovf),
      .entry            (t3_entry),
      .copy0            (t3_copy0),
      .copy1            (t3_copy1),
      .copy0_taken      (t3_copy0_taken),
      .entry_ce         (t3_ce),
      .entry_ue         (t3_ue),
      .ms_hit           (t3_ms_hit),
      .ms_closed        (t3_ms_closed),
      .ms_full          (t3_ms_full),
      .ms_has_read      (t3_ms_has_read),
      .ms_noalloc       (t3_ms_noalloc),
      .ms_rsv           (t3_ms_rsv),
      .wb_hit           (t3_wb_hit),
      .wb_fwd           (t3_wb_fwd),
      .wb_idx           (t3_wb_idx),
      .rec_same_set     (t3_same_set),
      .rec_same_line    (t3_same_line),
      .rec_line_hazard  (rec_line_hazard),
      .rec_rsv          (rec_rsv),
      .rec_dirty_valid  (rec_dirty_valid),
      .rec_dirty_way    (rec_dirty_way),
      .rec_fix_valid    (rec_fix_valid),
      .rec_fix_inval    (rec_fix_inval),
      .rec_fix_way      (rec_fix_way),
      .rec_wb_valid     (rec_wb_valid),
      .rec_wb_idx       (rec_wb_idx),
      .victim_valid     (rp_t3_victim_valid),
      .rsv              (t3_rsv),
      .match            (t3_match),
      .out_kill         (d_kill),
      .out_replay       (d_replay),
      .out_hit          (d_hit),
      .out_fwd          (d_fwd),
      .out_merge        (d_merge),
      .out_resp         (d_resp),
      .out_alloc        (d_alloc),
      .out_noalloc      (d_noalloc),
      .out_wthru        (d_wthru),
      .hit_way          (d_hit_way),
      .way_valid        (t3_way_valid),
      .way_dirty        (t3_way_dirty),
      .dirty_set        (d_dirty_set),
      .hit_dirty        (d_hit_dirty),
      .fix_valid        (d_fix_valid),
      .fix_inval        (d_fix_inval),
      .fix_way          (d_fix_way),
      .fix_entry        (d_fix_entry)
  );

  // Reserve for a system op only what older commits really allocated
  // A system op is not cancelled by a replay at T4, so the victim of an op
  // that replays there must not hide a way from it.
  assign t3_sys_rsv = t3_ms_rsv | t3_old_rsv |
      ({WAYS{t3_same_set[0] && t4_commit && t4_alloc}} & t4_victim_sel);
  assign t3_rsv_seen = t3_sys ? t3_sys_rsv : t3_rsv;

  // Act on maintenance steps and retires
  akg_tagpipe_sysop #(
      .WAYS (WAYS),
      .SETS (SETS),
      .SET_W(SET_W),
      .WAY_W(WAY_W),
      .TAG_W(TAG_W)
  ) u_sysop (
      .clk               (clk),
      .rst_n             (rst_n),
      .grant_step        (grant_step),
      .grant_retire      (grant_retire),
      .rg_mt_valid       (rg_mt_valid),
      .dt_rt_valid       (dt_rt_valid),
      .rg_mt_op          (rg_mt_op),
      .rg_mt_set         (rg_mt_set),
      .rg_mt_ways        (rg_mt_ways),
      .rg_mt_range       (rg_mt_range),
      .rg_mt_lo          (rg_mt_lo),
      .rg_mt_hi          (rg_mt_hi),
      .dt_rt_way         (dt_rt_way),
      .dt_rt_tag         (dt_rt_tag),
      .dt_rt_any         (dt_rt_any),
      .t3_valid          (t3_sys),
      .t3_copy0          (t3_copy0),
      .t3_copy1          (t3_copy1),
      .t3_copy0_taken    (t3_copy0_taken),
      .t3_way_valid      (t3_way_valid),
      .t3_way_dirty      (t3_way_dirty),
      .t3_rsv            (t3_sys_rsv),
      .t3_fill_hazard    (|(t3_same_set & {h2_fill, h1_fill, t4_fill && !t4_op[P_FNOAL]})),
      .t4_way_tag        (t4_way_tag),
      .wb_free_valid     (wb_free_valid),
      .step_busy         (step_busy),
      .t4_valid          (t4_sys),
      .t4_may_write      (sys_may_write),
      .t4_may_wback      (sys_may_wback),
      .tag_write         (sys_tag_write),
      .tag_way           (sys_tag_way),
      .tag_entry         (sys_tag_entry),
      .wback             (sys_wback),
      .wback_tag         (sys_wback_tag),
      .tp_mt_done_valid  (tp_mt_done_valid),
      .tp_mt_done_acted  (tp_mt_done_acted),
      .tp_mt_done_wback  (tp_mt_done_wback),
      .tp_mt_done_more   (tp_mt_done_more),
      .tp_mt_done_wait_wb(tp_mt_done_wait_wb),
      .tp_mt_done_way    (tp_mt_done_way),
      .tp_rt_done_valid  (tp_rt_done_valid),
      .tp_rt_done_retry  (tp_rt_done_retry),
      .tp_rt_done_acted  (tp_rt_done_acted),
      .tp_rt_done_wb     (tp_rt_done_wb),
      .retire_claim      (retire_claim)
  );

  // Keep front ops off a freeing write-back entry while a system op waits for one
  assign wb_claim = rg_mt_wb_claim || retire_claim;

  // Find the MSHR entries a step must wait for
  akg_tagpipe_mswait #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .MSHRS (MSHRS),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .MSHR_W(MSHR_W)
  ) u_mswait (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_step    (rg_mt_valid && !step_busy),
      .rg_mt_set    (rg_mt_set),
      .rg_mt_ways   (rg_mt_ways),
      .rg_mt_range  (rg_mt_range),
      .rg_mt_lo     (rg_mt_lo),
      .rg_mt_hi     (rg_mt_hi),
      .alloc_valid  (tp_ms_alloc_valid),
      .alloc_idx    (tp_ms_alloc_idx),
      .alloc_line   (tp_ms_alloc_line),
      .alloc_way    (tp_ms_alloc_way),
      .alloc_noalloc(tp_ms_alloc_noalloc),
      .free_valid   (tp_fill_cmt_valid),
      .free_idx     (tp_fill_cmt_idx),
      .wait_mask    (step_wait_mask)
  );

  assign tp_mt_done_ms = tp_mt_done_valid ? step_wait_mask : {MSHRS{1'b0}};

  // Register the plan and commit at T4
  akg_tagpipe_commit #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .MSHRS (MSHRS),
      .WBUFS (WBUFS),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .MSHR_W(MSHR_W),
      .WBUF_W(WBUF_W),
      .TAG_W (TAG_W),
      .RECS  (RECS),
      .OP_W  (OP_W)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .t3_front(t3_front),
      .t3_fill(t3_fill),
      .t3_op(t3_op),
      .d_kill(d_kill),
      .d_replay(d_replay),
      .d_hit(d_hit),
      .d_fwd(d_fwd),
      .d_merge(d_merge),
      .d_resp(d_resp),
      .d_alloc(d_alloc),
      .d_noalloc(d_noalloc),
      .d_wthru(d_wthru),
      .d_hit_way(d_hit_way),
      .d_dirty_set(d_dirty_set),
      .d_hit_dirty(d_hit_dirty),
      .d_fix_valid(d_fix_valid),
      .d_fix_inval(d_fix_inval),
      .d_fix_way(d_fix_way),
      .d_fix_entry(d_fix_entry),
      .rp_t3_err(rp_t3_err),
      .rp_t3_victim_dirty(rp_t3_victim_dirty),
      .rp_t3_victim_way(rp_t3_victim_way),
      .grant_fill(grant_fill),
      .fill_meets_t3(fill_meets_t3),
      .t3_way_valid(t3_way_valid),
      .t3_entry(t3_entry),
      .t3_ms_idx(t3_ms_idx),
      .t3_wb_idx(t3_wb_idx),
      .t4_sys(t4_sys),
      .sys_may_wback(sys_may_wback),
      .sys_tag_write(sys_tag_write),
      .sys_wback(sys_wback),
      .sys_wback_tag(sys_wback_tag),
      .sys_tag_way(sys_tag_way),
      .fill_soon(fill_soon),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .wb_claim(wb_claim),
      .dt_rt_room(dt_rt_room),
      .ms_cmt_promote(ms_cmt_promote),
      .flt_drop_valid(flt_drop_valid),
      .flt_drop_addr(flt_drop_addr),
      .t4_front(t4_front),
      .t4_fill(t4_fill),
      .t4_op(t4_op),
      .t4_hit(t4_hit),
      .t4_alloc(t4_alloc),
      .t4_hit_way(t4_hit_way),
      .t4_victim_way(t4_victim_way),
      .t4_victim_sel(t4_victim_sel),
      .t4_way_tag(t4_way_tag),
      .t4_dirty_set(t4_dirty_set),
      .t4_fix_valid(t4_fix_valid),
      .t4_fix_way(t4_fix_way),
      .t4_fix_entry(t4_fix_entry),
      .t4_commit(t4_commit),
      .t4_replay_any(t4_replay_any),
      .h1_line(h1_line),
      .h1_rsv_valid(h1_rsv_valid),
      .h1_rsv_way(h1_rsv_way),
      .h1_fill(h1_fill),
      .h1_fill_way(h1_fill_way),
      .h2_fill(h2_fill),
      .h1_sys_write(h1_sys_write),
      .h2_sys_write(h2_sys_write),
      .rec_line_hazard(rec_line_hazard),
      .rec_dirty_valid(rec_dirty_valid),
      .rec_dirty_way(rec_dirty_way),
      .rec_fix_valid(rec_fix_valid),
      .rec_fix_inval(rec_fix_inval),
      .rec_fix_way(rec_fix_way),
      .rec_wb_valid(rec_wb_valid),
      .rec_wb_idx(rec_wb_idx),
      .tp_cmt_valid(tp_cmt_valid),
      .tp_cmt_qid(tp_cmt_qid),
      .tp_cmt_replay(tp_cmt_replay),
      .tp_cmt_park(tp_cmt_park),
      .tp_ms_alloc_valid(tp_ms_alloc_valid),
      .tp_ms_alloc_idx(tp_ms_alloc_idx),
      .tp_ms_alloc_line(tp_ms_alloc_line),
      .tp_ms_alloc_way(tp_ms_alloc_way),
      .tp_ms_alloc_noalloc(tp_ms_alloc_noalloc),
      .tp_ms_alloc_fetch(tp_ms_alloc_fetch),
      .tp_ms_alloc_write(tp_ms_alloc_write),
      .tp_ms_alloc_slot(tp_ms_alloc_slot),
      .tp_ms_merge_valid(tp_ms_merge_valid),
      .tp_ms_merge_idx(tp_ms_merge_idx),
      .tp_ms_merge_write(tp_ms_merge_write),
      .tp_ms_merge_slot(tp_ms_merge_slot),
      .tp_wb_alloc_valid(tp_wb_alloc_valid),
      .tp_wb_alloc_idx(tp_wb_alloc_idx),
      .tp_wb_alloc_line(tp_wb_alloc_line),
      .tp_wb_alloc_wthru(tp_wb_alloc_wthru),
      .tp_wb_alloc_slot(tp_wb_alloc_slot),
      .tp_dop_valid(tp_dop_valid),
      .tp_dop_cmt_valid(tp_dop_cmt_valid),
      .tp_dop_kind(tp_dop_kind),
      .tp_dop_set(tp_dop_set),
      .tp_dop_way(tp_dop_way),
      .tp_dop_slot(tp_dop_slot),
      .tp_dop_write(tp_dop_write),
      .tp_dop_half(tp_dop_half),
      .tp_dop_half_full(tp_dop_half_full),
      .tp_dop_resp(tp_dop_resp),
      .tp_dop_mshr(tp_dop_mshr),
      .tp_dop_wbuf(tp_dop_wbuf),
      .tp_dop_noalloc(tp_dop_noalloc),
      .tp_dop_tag(tp_dop_tag),
      .tp_dop_dirty(tp_dop_dirty),
      .tp_tag_lost_valid(tp_tag_lost_valid),
      .tp_tag_lost_way(tp_tag_lost_way),
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .tp_rp_upd_valid(tp_rp_upd_valid),
      .tp_rp_upd_promote(tp_rp_upd_promote),
      .tp_rp_upd_way(tp_rp_upd_way),
      .tp_rp_upd_alloc(tp_rp_upd_alloc),
      .tp_evt_valid(tp_evt_valid),
      .tp_evt_part(tp_evt_part),
      .tp_evt_hit(tp_evt_hit),
      .tp_evt_evict(tp_evt_evict),
      .tp_evt_wback(tp_evt_wback),
      .tp_tag_err_valid(tp_tag_err_valid),
      .tp_tag_err_code(tp_tag_err_code),
      .tp_tag_err_addr(tp_tag_err_addr),
      .tp_state_err_valid(tp_state_err_valid),
      .tp_state_err_code(tp_state_err_code),
      .tp_state_err_addr(tp_state_err_addr),
      .tp_flt_err_valid(tp_flt_err_valid),
      .tp_flt_err_code(tp_flt_err_code),
      .tp_flt_err_addr(tp_flt_err_addr)
  );

endmodule
