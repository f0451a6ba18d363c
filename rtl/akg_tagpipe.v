// Tag pipeline
`include "akg_defs.vh"

module akg_tagpipe #(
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
    parameter FLT_ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,
    input wire fe_op_valid,
    input wire [`AKG_QID_W-1:0] fe_op_qid,
    input wire fe_op_write,
    input wire [`AKG_LINE_W-1:0] fe_op_line,
    input wire [`AKG_PART_W-1:0] fe_op_part,
    input wire [`AKG_PART_W-1:0] fe_op_alloc_part,
    input wire fe_op_stash,
    input wire [`AKG_SLOT_W-1:0] fe_op_slot,
    input wire [1:0] fe_op_half,
    input wire [1:0] fe_op_half_full,
    input wire [`AKG_QDEPTH-1:0] fe_kill,
    output wire tp_op_ready,
    output wire tp_cmt_valid,
    output wire [`AKG_QID_W-1:0] tp_cmt_qid,
    output wire tp_cmt_replay,
    output wire tp_cmt_park,
    output wire tp_unpark,
    output wire tp_rp_rd_valid,
    output wire [SET_W-1:0] tp_rp_rd_set,
    output wire [GROUPS-1:0] tp_rp_t3_group_mask,
    output wire [WAYS-1:0] tp_rp_t3_rsv,
    output wire [WAYS-1:0] tp_rp_t3_dirty,
    input wire rp_t3_victim_valid,
    input wire [WAY_W-1:0] rp_t3_victim_way,
    input wire rp_t3_victim_dirty,
    input wire rp_t3_err,
    output wire tp_rp_upd_valid,
    output wire tp_rp_upd_promote,
    output wire [WAY_W-1:0] tp_rp_upd_way,
    output wire tp_rp_upd_alloc,
    input wire rp_init_done,
    output wire tp_t1_valid,
    output wire [`AKG_LINE_W-1:0] tp_t1_line,
    input wire ms_t2_hit,
    input wire [MSHR_W-1:0] ms_t2_idx,
    input wire ms_t2_closed,
    input wire ms_t2_full,
    input wire ms_t2_has_read,
    input wire ms_t2_noalloc,
    input wire [WAYS-1:0] ms_t2_rsv,
    input wire ms_free_valid,
    input wire [MSHR_W-1:0] ms_free_idx,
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
    input wire ms_fill_valid,
    input wire [MSHR_W-1:0] ms_fill_idx,
    input wire [`AKG_LINE_W-1:0] ms_fill_line,
    input wire [WAY_W-1:0] ms_fill_way,
    input wire ms_fill_dirty,
    input wire [1:0] ms_fill_resp,
    input wire ms_fill_noalloc,
    output wire tp_fill_grant,
    output wire tp_fill_cmt_valid,
    output wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire ms_cmt_promote,
    input wire [2:0] ms_cmt_ntgt,
    input wire wb_t2_hit,
    input wire [WBUF_W-1:0] wb_t2_idx,
    input wire wb_t2_fwd,
    input wire wb_free_valid,
    input wire [WBUF_W-1:0] wb_free_idx,
    output wire tp_wb_alloc_valid,
    output wire [WBUF_W-1:0] tp_wb_alloc_idx,
    output wire [`AKG_LINE_W-1:0] tp_wb_alloc_line,
    output wire tp_wb_alloc_wthru,
    output wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot,
    output wire tp_dop_valid,
    output wire tp_dop_cmt_valid,
    output wire tp_dop_sys,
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
    output wire [`AKG_LINE_W-SET_W-1:0] tp_dop_tag,
    output wire tp_dop_dirty,
    input wire dt_hold_req,
    output wire tp_init_done,
    input wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire rg_mt_valid,
    input wire [1:0] rg_mt_op,
    input wire [SET_W-1:0] rg_mt_set,
    input wire [WAYS-1:0] rg_mt_ways,
    input wire rg_mt_range,
    input wire [`AKG_LINE_W-1:0] rg_mt_lo,
    input wire [`AKG_LINE_W-1:0] rg_mt_hi,
    input wire rg_mt_wb_claim,
    output wire tp_mt_ready,
    output wire tp_mt_done_valid,
    output wire tp_mt_done_acted,
    output wire tp_mt_done_wback,
    output wire tp_mt_done_more,
    output wire tp_mt_done_wait_wb,
    output wire [WAY_W-1:0] tp_mt_done_way,
    output wire [MSHRS-1:0] tp_mt_done_ms,
    input wire dt_rt_valid,
    input wire [SET_W-1:0] dt_rt_set,
    input wire [WAY_W-1:0] dt_rt_way,
    input wire [`AKG_LINE_W-SET_W-1:0] dt_rt_tag,
    input wire dt_rt_any,
    input wire dt_rt_room,
    output wire tp_rt_ready,
    output wire tp_rt_done_valid,
    output wire tp_rt_done_retry,
    output wire tp_rt_done_acted,
    output wire tp_rt_done_wb,
    output wire tp_tag_lost_valid,
    output wire [WAY_W-1:0] tp_tag_lost_way,
    input wire wb_fail_valid,
    input wire [`AKG_LINE_W-1:0] wb_fail_line,
    input wire [FLT_ENTRIES-1:0] rg_flt_clear,
    input wire rg_flt_ovf_clear,
    output wire [FLT_ENTRIES-1:0] tp_flt_valid,
    output wire [FLT_ENTRIES*`AKG_LINE_W-1:0] tp_flt_line,
    output wire tp_flt_ovf,
    output wire [`AKG_LINE_W-1:0] tp_flt_drop_line,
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

  localparam TAG_W = `AKG_LINE_W - SET_W;
  localparam ENTRY_W = TAG_W + 2;
  localparam RECS = 3;
  localparam HOLD_W = 4;
  localparam DT_HOLD_W = 3;
  localparam LINE_W = `AKG_LINE_W;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  `include "akg_tagpipe_op.vh"
  localparam OP_W = P_LINE + LINE_W;

  // Initialization walk
  reg walk_busy_reg;
  reg walk_done_reg;
  reg [SET_W-1:0] walk_set_reg;

  // T0 arbitration
  wire t4_tag_write;
  wire grant_fill;
  wire grant_front;
  wire grant_sys;
  wire grant_step;
  wire grant_retire;
  wire sys_first;
  wire [SET_W-1:0] t0_read_set;
  wire fill_recent;
  wire cancel;

  // Fill tag write
  wire fill_ok;
  wire fill_dirty;
  wire [ENTRY_W-1:0] fill_entry;

  // Stage registers
  wire [OP_W-1:0] t0_op;
  reg t1_front;
  reg t1_fill;
  reg t1_sys;
  reg t2_sys;
  reg t3_sys;
  reg [OP_W-1:0] t1_op;
  reg t2_front;
  reg t2_fill;
  reg t2_fill_hazard;
  reg [OP_W-1:0] t2_op;
  reg t3_front;
  reg t3_fill;
  reg t3_fill_hazard;
  reg [OP_W-1:0] t3_op;
  wire t2_flt_hit;
  wire [WAYS*ENTRY_W-1:0] t3_entry;
  wire [WAYS*ENTRY_W-1:0] t3_copy0;
  wire [WAYS*ENTRY_W-1:0] t3_copy1;
  wire [WAYS-1:0] t3_copy0_taken;
  wire [WAYS-1:0] t3_ce;
  wire [WAYS-1:0] t3_ue;

  // Line compares at T0
  wire [LINE_W-1:0] t1_line;
  wire [LINE_W-1:0] t2_line;
  wire [LINE_W-1:0] t3_line;
  wire [LINE_W-1:0] t4_line;
  wire fill_meets_t1;
  wire fill_meets_t2;
  wire fill_meets_t3;

  // Ops at T4
  wire t4_sys;
  wire t4_front;
  wire t4_fill;
  wire [OP_W-1:0] t4_op;
  wire t4_hit;
  wire [WAY_W-1:0] t4_hit_way;
  wire t4_dirty_set;
  wire t4_dirty_write;
  wire t4_fix_valid;
  wire [WAY_W-1:0] t4_fix_way;
  wire [ENTRY_W-1:0] t4_fix_entry;
  wire t4_commit;
  wire t4_replay_any;
  wire [SET_W-1:0] t4_set;
  wire t4_write;
  wire fill_soon;
  wire sys_may_write;
  wire sys_tag_write;
  wire [WAY_W-1:0] sys_tag_way;
  wire [ENTRY_W-1:0] sys_tag_entry;
  wire flt_drop_valid;
  wire [`AKG_ADDR_W-1:0] flt_drop_addr;

  // Tag array ports
  reg [WAYS-1:0] array_wr_en;
  reg [WAYS-1:0] array_wr_sel;
  reg [SET_W-1:0] array_wr_set;
  reg [ENTRY_W-1:0] array_entry_a;
  integer w;

  // Walk every set once after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy_reg <= 1'b1;
      walk_done_reg <= 1'b0;
      walk_set_reg  <= {SET_W{1'b0}};
    end else if (walk_busy_reg) begin
      walk_set_reg <= walk_set_reg + 1'b1;
      if (walk_set_reg == LAST_SET) begin
        walk_busy_reg <= 1'b0;
        walk_done_reg <= 1'b1;
      end
    end
  end

  assign tp_init_done = walk_done_reg && rp_init_done;

  // Copy the init flag for the arbiter
  // The replacement unit's flag has a wide fan-out and began the fill grant's worst path, so T0
  // opens from a local register a cycle after tp_init_done rises.
  reg arb_init_done_reg;

  always @(posedge clk) begin
    if (!rst_n) arb_init_done_reg <= 1'b0;
    else arb_init_done_reg <= tp_init_done;
  end

  // Arbitrate T0
  assign t4_tag_write = t4_dirty_set || t4_fix_valid || sys_may_write;

  // Set the dirty bit only for a write hit that commits
  // A hit replays without room for its retire, and the replayed write must still find the line
  // clean. The T0 hold above keeps the early term.
  assign t4_dirty_write = t4_dirty_set && dt_rt_room;

  akg_tagpipe_arb #(
      .HOLD_W   (HOLD_W),
      .DT_HOLD_W(DT_HOLD_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (arb_init_done_reg),
      .t4_tag_write    (t4_tag_write),
      .fe_op_valid     (fe_op_valid),
      .ms_fill_valid   (ms_fill_valid),
      .fill_room       (dt_rt_room),
      .rg_mt_valid     (rg_mt_valid),
      .dt_rt_valid     (dt_rt_valid),
      .sys_in_flight   (t1_sys || t2_sys || t3_sys),
      .t4_fill         (t4_fill),
      .ms_cmt_ntgt     (ms_cmt_ntgt),
      .write_hit_commit(t4_commit && t4_hit && t4_write),
      .dt_hold_req     (dt_hold_req),
      .grant_fill      (grant_fill),
      .grant_front     (grant_front),
      .grant_sys       (grant_sys),
      .grant_step      (grant_step),
      .grant_retire    (grant_retire),
      .sys_first       (sys_first),
      .fill_recent     (fill_recent)
  );

  assign tp_op_ready = grant_front;
  assign tp_dop_sys = t4_sys;
  assign tp_mt_ready = grant_step;
  assign tp_rt_ready = grant_retire;
  assign tp_fill_grant = grant_fill;
  assign tp_unpark = grant_fill;
  assign tp_rp_rd_valid = grant_fill || grant_front;
  assign tp_rp_rd_set = ms_fill_valid ? ms_fill_line[SET_W-1:0] : fe_op_line[SET_W-1:0];

  // Compare the granted fill with older front ops
  assign t1_line = t1_op[P_LINE+:LINE_W];
  assign t2_line = t2_op[P_LINE+:LINE_W];
  assign t3_line = t3_op[P_LINE+:LINE_W];
  assign t4_line = t4_op[P_LINE+:LINE_W];
  assign fill_meets_t1 = t1_front && (t1_line == ms_fill_line);
  assign fill_meets_t2 = t2_front && (t2_line == ms_fill_line);
  assign fill_meets_t3 = t3_front && (t3_line == ms_fill_line);
  assign t4_set = t4_line[SET_W-1:0];
  assign t4_write = t4_op[P_WRITE];

  // Form the fill tag entry
  // The dirty bit is the entry's own. A front write to the line in T1 to T3 replays on the fill
  // hazard, and one at T4 can only merge into an entry that a write allocated, so marking the line
  // dirty for them would only let a replayed write that is then refused leave it dirty.
  assign fill_ok = !ms_fill_resp[1];
  assign fill_dirty = ms_fill_dirty;
  assign fill_entry = fill_ok ? {fill_dirty, 1'b1, ms_fill_line[LINE_W-1:SET_W]} : {ENTRY_W{1'b0}};

  // Drive the tag RAM ports
  // A waiting fill sets the write address and entry whether or not it is granted, so the late
  // grant reaches only the enables. No read is made while a fill waits.
  always @* begin
    array_wr_en   = {WAYS{1'b0}};
    array_wr_sel  = {WAYS{1'b0}};
    array_wr_set  = t4_set;
    array_entry_a = {1'b1, 1'b1, t4_line[LINE_W-1:SET_W]};
    if (walk_busy_reg) begin
      array_wr_en   = {WAYS{1'b1}};
      array_wr_set  = walk_set_reg;
      array_entry_a = {ENTRY_W{1'b0}};
    end else if (sys_may_write) begin
      array_wr_sel = {WAYS{1'b1}};
      for (w = 0; w < WAYS; w = w + 1)
      if (sys_tag_write && (sys_tag_way == w[WAY_W-1:0])) array_wr_en[w] = 1'b1;
    end else if (t4_tag_write) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (t4_dirty_write && (t4_hit_way == w[WAY_W-1:0])) array_wr_en[w] = 1'b1;
        if (t4_fix_valid && (t4_fix_way == w[WAY_W-1:0]) && !(t4_dirty_write && (t4_hit_way == w[WAY_W-1:0]))) begin
          array_wr_en[w]  = 1'b1;
          array_wr_sel[w] = 1'b1;
        end
      end
    end else if (ms_fill_valid) begin
      array_wr_set  = ms_fill_line[SET_W-1:0];
      array_entry_a = fill_entry;
      if (grant_fill && !ms_fill_noalloc)
        for (w = 0; w < WAYS; w = w + 1) if (ms_fill_way == w[WAY_W-1:0]) array_wr_en[w] = 1'b1;
    end
  end

  akg_tagpipe_array #(
      .WAYS (WAYS),
      .SETS (SETS),
      .SET_W(SET_W),
      .TAG_W(TAG_W)
  ) u_array (
      .clk       (clk),
      .rd_en     (grant_front || grant_sys),
      .rd_set    (t0_read_set),
      .wr_en     (array_wr_en),
      .wr_sel    (array_wr_sel),
      .wr_set    (array_wr_set),
      .wr_entry_a(array_entry_a),
      .wr_entry_b(t4_sys ? sys_tag_entry : t4_fix_entry),
      .t3_entry  (t3_entry),
      .t3_copy0  (t3_copy0),
      .t3_copy1  (t3_copy1),
      .t3_copy0_taken(t3_copy0_taken),
      .t3_ce     (t3_ce),
      .t3_ue     (t3_ue)
  );

  // Pack the op entering T0
  // The choice follows the requests rather than the grants, which come late,
  // and the stage flags say whether anything entered. A fill is held, as in
  // the arbiter, while akg_data has no retire room. A system op carries
  // only its line, and its set is all that the lookup and the bypass compares
  // use. Its operands stay in akg_tagpipe_sysop.
  assign t0_read_set = sys_first ? (dt_rt_valid ? dt_rt_set : rg_mt_set) : fe_op_line[SET_W-1:0];
  assign t0_op = (ms_fill_valid && dt_rt_room) ?
      {ms_fill_line, ms_fill_noalloc, ms_fill_resp, ms_fill_way, ms_fill_idx, 2'b00, 2'b00,
       {`AKG_SLOT_W{1'b0}}, 1'b0, {`AKG_PART_W{1'b0}}, {`AKG_PART_W{1'b0}}, 1'b0,
       {`AKG_QID_W{1'b0}}} :
      sys_first ?
      {(dt_rt_valid ? {dt_rt_tag, dt_rt_set} : {rg_mt_lo[LINE_W-1:SET_W], rg_mt_set}),
       {(OP_W - LINE_W) {1'b0}}} :
      {fe_op_line, 1'b0, 2'b00, {WAY_W{1'b0}}, {MSHR_W{1'b0}}, fe_op_half_full, fe_op_half,
       fe_op_slot, fe_op_stash, fe_op_alloc_part, fe_op_part, fe_op_write, fe_op_qid};

  // Advance T1 to T3
  // A replay at T4 cancels every younger front op, but never a system op.
  assign cancel = t4_front && t4_replay_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_front <= 1'b0;
      t1_fill <= 1'b0;
      t1_sys <= 1'b0;
      t2_sys <= 1'b0;
      t3_sys <= 1'b0;
      t2_front <= 1'b0;
      t2_fill <= 1'b0;
      t3_front <= 1'b0;
      t3_fill <= 1'b0;
      t2_fill_hazard <= 1'b0;
      t3_fill_hazard <= 1'b0;
    end else begin
      t1_front <= grant_front && !cancel;
      t1_fill <= grant_fill;
      t1_sys <= grant_sys;
      t2_sys <= t1_sys;
      t3_sys <= t2_sys;
      t2_front <= t1_front && !cancel;
      t2_fill <= t1_fill;
      t3_front <= t2_front && !cancel;
      t3_fill <= t2_fill;
      t2_fill_hazard <= grant_fill && fill_meets_t1;
      t3_fill_hazard <= t2_fill_hazard || (grant_fill && fill_meets_t2);
    end
  end

  always @(posedge clk) begin
    t1_op <= t0_op;
    t2_op <= t1_op;
    t3_op <= t2_op;
  end

  assign tp_t1_valid = t1_front || t1_sys;
  assign tp_t1_line = t1_line;

  // Look the line up in the failed-line table
  akg_tagpipe_flt #(
      .ENTRIES(FLT_ENTRIES)
  ) u_flt (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_fail_valid   (wb_fail_valid),
      .wb_fail_line    (wb_fail_line),
      .rg_flt_clear    (rg_flt_clear),
      .rg_flt_ovf_clear(rg_flt_ovf_clear),
      .t1_valid        (t1_front),
      .t1_line         (t1_line),
      .t2_hit          (t2_flt_hit),
      .tp_flt_valid    (tp_flt_valid),
      .tp_flt_line     (tp_flt_line),
      .tp_flt_ovf      (tp_flt_ovf),
      .tp_flt_drop_line(tp_flt_drop_line),
      .drop_valid      (flt_drop_valid),
      .drop_addr       (flt_drop_addr)
  );

  // Park only when no granted fill is still to free an entry
  assign fill_soon = t1_fill || t2_fill || t3_fill || fill_recent;

  // Resolve the lookup at T3 and commit at T4
  akg_tagpipe_lookup #(
      .WAYS  (WAYS),
      .SETS  (SETS),
      .MSHRS (MSHRS),
      .WBUFS (WBUFS),
      .PARTS (PARTS),
      .SET_W (SET_W),
      .WAY_W (WAY_W),
      .GROUPS(GROUPS),
      .MSHR_W(MSHR_W),
      .WBUF_W(WBUF_W),
      .TAG_W (TAG_W),
      .RECS  (RECS),
      .OP_W  (OP_W)
  ) u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .t2_op(t2_op),
      .t3_op(t3_op),
      .t3_front(t3_front),
      .t3_fill(t3_fill),
      .t3_sys(t3_sys),
      .t3_fill_hazard(t3_fill_hazard),
      .cancel(cancel),
      .grant_fill(grant_fill),
      .grant_step(grant_step),
      .grant_retire(grant_retire),
      .fill_meets_t3(fill_meets_t3),
      .fe_kill(fe_kill),
      .rg_gmask(rg_gmask),
      .ms_t2_hit(ms_t2_hit),
      .ms_t2_idx(ms_t2_idx),
      .ms_t2_closed(ms_t2_closed),
      .ms_t2_full(ms_t2_full),
      .ms_t2_has_read(ms_t2_has_read),
      .ms_t2_noalloc(ms_t2_noalloc),
      .ms_t2_rsv(ms_t2_rsv),
      .wb_t2_hit(wb_t2_hit),
      .wb_t2_idx(wb_t2_idx),
      .wb_t2_fwd(wb_t2_fwd),
      .t2_flt_hit(t2_flt_hit),
      .flt_ovf(tp_flt_ovf),
      .t3_entry(t3_entry),
      .t3_copy0(t3_copy0),
      .t3_copy1(t3_copy1),
      .t3_copy0_taken(t3_copy0_taken),
      .t3_ce(t3_ce),
      .t3_ue(t3_ue),
      .rp_t3_victim_valid(rp_t3_victim_valid),
      .rp_t3_victim_way(rp_t3_victim_way),
      .rp_t3_victim_dirty(rp_t3_victim_dirty),
      .rp_t3_err(rp_t3_err),
      .rg_mt_valid(rg_mt_valid),
      .rg_mt_op(rg_mt_op),
      .rg_mt_set(rg_mt_set),
      .rg_mt_ways(rg_mt_ways),
      .rg_mt_range(rg_mt_range),
      .rg_mt_lo(rg_mt_lo),
      .rg_mt_hi(rg_mt_hi),
      .rg_mt_wb_claim(rg_mt_wb_claim),
      .dt_rt_valid(dt_rt_valid),
      .dt_rt_way(dt_rt_way),
      .dt_rt_tag(dt_rt_tag),
      .dt_rt_any(dt_rt_any),
      .dt_rt_room(dt_rt_room),
      .fill_soon(fill_soon),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .ms_cmt_promote(ms_cmt_promote),
      .flt_drop_valid(flt_drop_valid),
      .flt_drop_addr(flt_drop_addr),
      .tp_rp_t3_group_mask(tp_rp_t3_group_mask),
      .tp_rp_t3_rsv(tp_rp_t3_rsv),
      .tp_rp_t3_dirty(tp_rp_t3_dirty),
      .t4_sys(t4_sys),
      .sys_may_write(sys_may_write),
      .sys_tag_write(sys_tag_write),
      .sys_tag_way(sys_tag_way),
      .sys_tag_entry(sys_tag_entry),
      .t4_front(t4_front),
      .t4_fill(t4_fill),
      .t4_op(t4_op),
      .t4_hit(t4_hit),
      .t4_hit_way(t4_hit_way),
      .t4_dirty_set(t4_dirty_set),
      .t4_fix_valid(t4_fix_valid),
      .t4_fix_way(t4_fix_way),
      .t4_fix_entry(t4_fix_entry),
      .t4_commit(t4_commit),
      .t4_replay_any(t4_replay_any),
      .tp_mt_done_valid(tp_mt_done_valid),
      .tp_mt_done_acted(tp_mt_done_acted),
      .tp_mt_done_wback(tp_mt_done_wback),
      .tp_mt_done_more(tp_mt_done_more),
      .tp_mt_done_wait_wb(tp_mt_done_wait_wb),
      .tp_mt_done_way(tp_mt_done_way),
      .tp_mt_done_ms(tp_mt_done_ms),
      .tp_rt_done_valid(tp_rt_done_valid),
      .tp_rt_done_retry(tp_rt_done_retry),
      .tp_rt_done_acted(tp_rt_done_acted),
      .tp_rt_done_wb(tp_rt_done_wb),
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
