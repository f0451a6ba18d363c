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
    input wire dt_rt_clean,
    output wire tp_rt_ready,
    output wire tp_rt_done_valid,
    output wire tp_rt_done_retry,
    output wire tp_rt_done_acted,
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

  // Op fields from T0 to T4
  localparam P_QID = 0;
  localparam P_WRITE = P_QID + `AKG_QID_W;
  localparam P_PART = P_WRITE + 1;
  localparam P_APART = P_PART + `AKG_PART_W;
  localparam P_STASH = P_APART + `AKG_PART_W;
  localparam P_SLOT = P_STASH + 1;
  localparam P_HALF = P_SLOT + `AKG_SLOT_W;
  localparam P_HFULL = P_HALF + 2;
  localparam P_MIDX = P_HFULL + 2;
  localparam P_FWAY = P_MIDX + MSHR_W;
  localparam P_FRESP = P_FWAY + WAY_W;
  localparam P_FNOAL = P_FRESP + 2;
  localparam P_LINE = P_FNOAL + 1;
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
  wire t4_sys;
  reg [OP_W-1:0] t1_op;
  reg t2_front;
  reg t2_fill;
  reg t2_fill_hazard;
  reg [OP_W-1:0] t2_op;
  reg t3_front;
  reg t3_fill;
  reg t3_fill_hazard;
  reg [OP_W-1:0] t3_op;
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
  wire t2_flt_hit;
  reg t3_flt_hit;
  wire [WAYS*ENTRY_W-1:0] t3_entry;
  wire [WAYS*ENTRY_W-1:0] t3_copy0;
  wire [WAYS*ENTRY_W-1:0] t3_copy1;
  wire [WAYS-1:0] t3_copy0_taken;
  wire [WAYS-1:0] t3_ce;
  wire [WAYS-1:0] t3_ue;

  // Line compares at T0 and T2
  wire [LINE_W-1:0] t1_line;
  wire [LINE_W-1:0] t2_line;
  wire [LINE_W-1:0] t3_line;
  wire [LINE_W-1:0] t4_line;
  wire fill_meets_t1;
  wire fill_meets_t2;
  wire fill_meets_t3;
  wire fill_meets_t4;
  wire [RECS-1:0] t2_same_set;
  wire [RECS-1:0] t2_same_line;

  // T3 decision
  wire [`AKG_PART_W-1:0] t2_alloc_part;
  reg [PARTS-1:0] t3_part_sel;
  reg [GROUPS-1:0] t3_group_mask;
  wire t3_kill;
  wire [RECS-1:0] rec_line_hazard;
  reg [WAYS-1:0] t2_old_rsv;
  reg [WAYS-1:0] t2_fill_free;
  reg [WAYS-1:0] t3_old_rsv;
  reg [WAYS-1:0] t4_victim_sel;
  wire [WAYS-1:0] rec_rsv;
  wire [RECS-1:0] rec_dirty_valid;
  wire [RECS*WAY_W-1:0] rec_dirty_way;
  wire [RECS-1:0] rec_fix_valid;
  wire [RECS-1:0] rec_fix_inval;
  wire [RECS*WAY_W-1:0] rec_fix_way;
  wire [RECS-1:0] rec_wb_valid;
  wire [RECS*WBUF_W-1:0] rec_wb_idx;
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
  wire d_fix_valid;
  wire d_fix_inval;
  wire [WAY_W-1:0] d_fix_way;
  wire [ENTRY_W-1:0] d_fix_entry;

  // T4 plan
  reg t4_front;
  reg t4_fill;
  reg [OP_W-1:0] t4_op;
  reg t4_fill_hazard;
  reg t4_kill;
  reg t4_replay;
  reg t4_hit;
  reg t4_fwd;
  reg t4_merge;
  reg t4_resp;
  reg t4_alloc;
  reg t4_noalloc;
  reg t4_wthru;
  reg [WAY_W-1:0] t4_hit_way;
  reg [WAY_W-1:0] t4_update_way;
  reg [WAY_W-1:0] t4_victim_way;
  reg [WAYS-1:0] t4_way_valid;
  wire t4_victim_line_valid;
  reg t4_victim_dirty;
  reg [WAYS*TAG_W-1:0] t4_way_tag;
  wire [TAG_W-1:0] t4_victim_tag;
  reg [MSHR_W-1:0] t4_ms_idx;
  reg [WBUF_W-1:0] t4_wb_idx;
  reg t4_dirty_set;
  reg t4_fix_valid;
  reg t4_fix_inval;
  reg [WAY_W-1:0] t4_fix_way;
  reg [ENTRY_W-1:0] t4_fix_entry;
  reg t4_state_err;
  reg t4_fill_ok;
  reg t4_clear;
  reg t4_need_mshr;

  // T4 commit
  wire [SET_W-1:0] t4_set;
  wire t4_write;
  wire need_mshr;
  wire need_wbuf;
  wire no_mshr;
  wire no_wbuf;
  wire fill_soon;
  wire t4_replay_any;
  wire t4_commit;
  wire t4_done;
  wire t4_fill_promote;

  // System op at T4
  wire sys_may_write;
  wire sys_may_wback;
  wire sys_tag_write;
  wire [WAY_W-1:0] sys_tag_way;
  wire [ENTRY_W-1:0] sys_tag_entry;
  wire sys_wback;
  wire [TAG_W-1:0] sys_wback_tag;
  wire [MSHRS-1:0] step_wait_mask;
  wire step_busy;
  wire retire_claim;
  wire wb_claim;
  wire flt_drop_valid;
  wire [`AKG_ADDR_W-1:0] flt_drop_addr;

  // Commit history of the two previous cycles
  reg [LINE_W-1:0] h1_line;
  reg h1_line_hazard;
  reg h1_rsv_valid;
  reg [WAY_W-1:0] h1_rsv_way;
  reg h1_dirty_valid;
  reg [WAY_W-1:0] h1_dirty_way;
  reg h1_fix_valid;
  reg h1_fix_inval;
  reg [WAY_W-1:0] h1_fix_way;
  reg h1_fill;
  reg [WAY_W-1:0] h1_fill_way;
  reg h1_sys_write;
  reg h1_wb_valid;
  reg [WBUF_W-1:0] h1_wb_idx;
  reg h2_line_hazard;
  reg h2_dirty_valid;
  reg [WAY_W-1:0] h2_dirty_way;
  reg h2_fix_valid;
  reg h2_fix_inval;
  reg [WAY_W-1:0] h2_fix_way;
  reg h2_fill;
  reg h2_sys_write;
  reg h2_wb_valid;
  reg [WBUF_W-1:0] h2_wb_idx;

  // Tag array ports
  reg [WAYS-1:0] array_wr_en;
  reg [WAYS-1:0] array_wr_sel;
  reg [SET_W-1:0] array_wr_set;
  reg [ENTRY_W-1:0] array_entry_a;
  integer p;
  integer q;
  integer u;
  integer v;
  integer w;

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

  // Arbitrate T0
  assign t4_tag_write = t4_dirty_set || t4_fix_valid || sys_may_write;

  akg_tagpipe_arb #(
      .HOLD_W   (HOLD_W),
      .DT_HOLD_W(DT_HOLD_W)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (tp_init_done),
      .t4_tag_write    (t4_tag_write),
      .fe_op_valid     (fe_op_valid),
      .ms_fill_valid   (ms_fill_valid),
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
  assign tp_mt_ready = grant_step;
  assign tp_rt_ready = grant_retire;
  assign tp_fill_grant = grant_fill;
  assign tp_unpark = grant_fill;
  assign tp_rp_rd_valid = grant_fill || grant_front;
  assign tp_rp_rd_set = grant_fill ? ms_fill_line[SET_W-1:0] : fe_op_line[SET_W-1:0];

  // Compare the granted fill with older front ops
  assign t1_line = t1_op[P_LINE+:LINE_W];
  assign t2_line = t2_op[P_LINE+:LINE_W];
  assign t3_line = t3_op[P_LINE+:LINE_W];
  assign t4_line = t4_op[P_LINE+:LINE_W];
  assign fill_meets_t1 = t1_front && (t1_line == ms_fill_line);
  assign fill_meets_t2 = t2_front && (t2_line == ms_fill_line);
  assign fill_meets_t3 = t3_front && (t3_line == ms_fill_line);
  assign fill_meets_t4 = t4_front && (t4_line == ms_fill_line);

  // Form the fill tag entry
  assign fill_ok = !ms_fill_resp[1];
  assign fill_dirty = ms_fill_dirty || (fill_meets_t1 && t1_op[P_WRITE]) ||
      (fill_meets_t2 && t2_op[P_WRITE]) || (fill_meets_t3 && t3_op[P_WRITE]) ||
      (fill_meets_t4 && t4_op[P_WRITE]);
  assign fill_entry = fill_ok ? {fill_dirty, 1'b1, ms_fill_line[LINE_W-1:SET_W]} : {ENTRY_W{1'b0}};

  // Drive the tag RAM ports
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
        if (t4_dirty_set && (t4_hit_way == w[WAY_W-1:0])) array_wr_en[w] = 1'b1;
        if (t4_fix_valid && (t4_fix_way == w[WAY_W-1:0]) && !(t4_dirty_set && (t4_hit_way == w[WAY_W-1:0]))) begin
          array_wr_en[w]  = 1'b1;
          array_wr_sel[w] = 1'b1;
        end
      end
    end else if (grant_fill && !ms_fill_noalloc) begin
      array_wr_set  = ms_fill_line[SET_W-1:0];
      array_entry_a = fill_entry;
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
  // and the stage flags say whether anything entered. A system op carries
  // only its line, and its set is all that the lookup and the bypass compares
  // use. Its operands stay in akg_tagpipe_sysop.
  assign t0_read_set = sys_first ? (dt_rt_valid ? dt_rt_set : rg_mt_set) : fe_op_line[SET_W-1:0];
  assign t0_op = ms_fill_valid ?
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

  // Gather the three older commits, youngest first
  assign rec_line_hazard = {
    h2_line_hazard, h1_line_hazard, t4_front && (t4_alloc || t4_noalloc || t4_merge || t4_wthru)
  };
  assign rec_rsv = t3_old_rsv | ({WAYS{t3_same_set[0] && t4_front && t4_alloc}} & t4_victim_sel);
  assign rec_dirty_valid = {h2_dirty_valid, h1_dirty_valid, t4_dirty_set};
  assign rec_dirty_way = {h2_dirty_way, h1_dirty_way, t4_hit_way};
  assign rec_fix_valid = {h2_fix_valid, h1_fix_valid, t4_fix_valid};
  assign rec_fix_inval = {h2_fix_inval, h1_fix_inval, t4_fix_inval};
  assign rec_fix_way = {h2_fix_way, h1_fix_way, t4_fix_way};
  assign rec_wb_valid = {h2_wb_valid, h1_wb_valid, (t4_front && need_wbuf) || (t4_sys && sys_may_wback)};
  assign rec_wb_idx = {h2_wb_idx, h1_wb_idx, wb_free_idx};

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
      .flt_ovf          (tp_flt_ovf),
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
      .dt_rt_clean       (dt_rt_clean),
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

  assign t4_victim_tag = t4_way_tag[t4_victim_way*TAG_W+:TAG_W];
  assign t4_victim_line_valid = |(t4_victim_sel & t4_way_valid);

  // Check resources that free up to the commit cycle
  assign t4_set = t4_line[SET_W-1:0];
  assign t4_write = t4_op[P_WRITE];
  assign need_mshr = t4_need_mshr;
  assign need_wbuf = (t4_alloc && t4_victim_dirty) || t4_wthru;
  assign no_mshr = need_mshr && !ms_free_valid;
  assign no_wbuf = need_wbuf && (!wb_free_valid || wb_claim);

  // Park only when no granted fill is still to free an entry
  assign fill_soon = t1_fill || t2_fill || t3_fill || fill_recent;
  assign t4_replay_any = t4_front && !t4_kill && (t4_replay || t4_fill_hazard || no_mshr || no_wbuf);

  // Commit on the T3 outcome and the two resource checks
  // The commit reaches the MSHR and the replacement unit's T3 forward, so
  // everything but the free MSHR and write-back checks is folded into
  // t4_clear at T3.
  assign t4_commit = t4_clear && !no_mshr && !no_wbuf;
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

  // Issue the data op
  assign tp_dop_valid = t4_fill || sys_wback ||
      (t4_commit && (t4_hit || t4_fwd || t4_resp || t4_wthru || (t4_alloc && t4_victim_dirty)));
  assign tp_dop_kind = t4_fill ? `AKG_DOP_FILL :
      t4_hit ? (t4_write ? `AKG_DOP_WRITE : `AKG_DOP_READ) :
      t4_fwd ? `AKG_DOP_FWD :
      t4_resp ? `AKG_DOP_RESP :
      t4_wthru ? `AKG_DOP_WTHRU : `AKG_DOP_EVICT;
  assign tp_dop_set = t4_set;
  assign tp_dop_way = t4_fill ? t4_op[P_FWAY+:WAY_W] : t4_sys ? sys_tag_way :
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
  assign tp_dop_dirty = !t4_dirty_set;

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
      h1_dirty_valid <= t4_dirty_set;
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
