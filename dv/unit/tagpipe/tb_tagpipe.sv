// Tag pipeline unit testbench
`timescale 1ns / 1ps
`include "akg_defs.vh"

module tb_tagpipe;

  localparam WAYS = 8;
  localparam SETS = 1024;
  localparam SETS_USED = 8;
  localparam MSHRS = 4;
  localparam WBUFS = 2;
  localparam PARTS = 2;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam GROUPS = WAYS / 4;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUFS);
  localparam TAG_W = `AKG_LINE_W - SET_W;
  localparam ENTRY_W = TAG_W + 2;
  localparam CHK_W = (ENTRY_W <= 26) ? 6 : 7;
  localparam COPY_W = ENTRY_W + CHK_W;
  localparam ROW_W = 2 * COPY_W;
  localparam QDEPTH = `AKG_QDEPTH;
  localparam TAGS_USED = 24;
  localparam MAX_CYCLES = 200000;

  // Clock, reset and bookkeeping
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  longint cycle = 0;
  int passed = 0;
  int failed = 0;

  always #5 clk = !clk;

  // DUT ports
  reg fe_op_valid;
  reg [`AKG_QID_W-1:0] fe_op_qid;
  reg fe_op_write;
  reg [`AKG_LINE_W-1:0] fe_op_line;
  reg [`AKG_PART_W-1:0] fe_op_part;
  reg [`AKG_PART_W-1:0] fe_op_alloc_part;
  reg fe_op_stash;
  reg [`AKG_SLOT_W-1:0] fe_op_slot;
  reg [1:0] fe_op_half;
  reg [1:0] fe_op_half_full;
  reg [QDEPTH-1:0] fe_kill;
  wire tp_op_ready;
  wire tp_cmt_valid;
  wire [`AKG_QID_W-1:0] tp_cmt_qid;
  wire tp_cmt_replay;
  wire tp_cmt_park;
  wire tp_unpark;
  wire tp_rp_rd_valid;
  wire [SET_W-1:0] tp_rp_rd_set;
  wire [GROUPS-1:0] tp_rp_t3_group_mask;
  wire [WAYS-1:0] tp_rp_t3_rsv;
  reg rp_t3_victim_valid;
  reg [WAY_W-1:0] rp_t3_victim_way;
  wire [WAYS-1:0] tp_rp_t3_dirty;
  wire rp_t3_victim_dirty = tp_rp_t3_dirty[rp_t3_victim_way];
  reg rp_t3_err;
  wire tp_rp_upd_valid;
  wire tp_rp_upd_promote;
  wire [WAY_W-1:0] tp_rp_upd_way;
  wire tp_rp_upd_alloc;
  reg rp_init_done;
  wire tp_t1_valid;
  wire [`AKG_LINE_W-1:0] tp_t1_line;
  reg ms_t2_hit;
  reg [MSHR_W-1:0] ms_t2_idx;
  reg ms_t2_closed;
  reg ms_t2_full;
  reg ms_t2_has_read;
  reg ms_t2_noalloc;
  reg [WAYS-1:0] ms_t2_rsv;
  reg ms_free_valid;
  reg [MSHR_W-1:0] ms_free_idx;
  wire tp_ms_alloc_valid;
  wire [MSHR_W-1:0] tp_ms_alloc_idx;
  wire [`AKG_LINE_W-1:0] tp_ms_alloc_line;
  wire [WAY_W-1:0] tp_ms_alloc_way;
  wire tp_ms_alloc_noalloc;
  wire tp_ms_alloc_fetch;
  wire tp_ms_alloc_write;
  wire [`AKG_SLOT_W-1:0] tp_ms_alloc_slot;
  wire tp_ms_merge_valid;
  wire [MSHR_W-1:0] tp_ms_merge_idx;
  wire tp_ms_merge_write;
  wire [`AKG_SLOT_W-1:0] tp_ms_merge_slot;
  reg ms_fill_valid;
  reg [MSHR_W-1:0] ms_fill_idx;
  reg [`AKG_LINE_W-1:0] ms_fill_line;
  reg [WAY_W-1:0] ms_fill_way;
  reg ms_fill_dirty;
  reg [1:0] ms_fill_resp;
  reg ms_fill_noalloc;
  wire tp_fill_grant;
  wire tp_fill_cmt_valid;
  wire [MSHR_W-1:0] tp_fill_cmt_idx;
  reg [MSHRS-1:0] ms_promote_vec;
  reg [3*MSHRS-1:0] ms_ntgt_vec;
  wire ms_cmt_promote;
  wire [2:0] ms_cmt_ntgt;
  reg wb_t2_hit;
  reg [WBUF_W-1:0] wb_t2_idx;
  reg wb_t2_fwd;
  reg wb_free_valid;
  reg [WBUF_W-1:0] wb_free_idx;
  wire tp_wb_alloc_valid;
  wire [WBUF_W-1:0] tp_wb_alloc_idx;
  wire [`AKG_LINE_W-1:0] tp_wb_alloc_line;
  wire tp_wb_alloc_wthru;
  wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot;
  wire tp_dop_valid;
  wire [`AKG_DOP_W-1:0] tp_dop_kind;
  wire [SET_W-1:0] tp_dop_set;
  wire [WAY_W-1:0] tp_dop_way;
  wire [`AKG_SLOT_W-1:0] tp_dop_slot;
  wire tp_dop_write;
  wire [1:0] tp_dop_half;
  wire [1:0] tp_dop_half_full;
  wire [1:0] tp_dop_resp;
  wire [MSHR_W-1:0] tp_dop_mshr;
  wire [WBUF_W-1:0] tp_dop_wbuf;
  wire tp_dop_noalloc;
  reg dt_hold_req;
  wire tp_init_done;
  reg [PARTS*GROUPS-1:0] rg_gmask;
  wire [TAG_W-1:0] tp_dop_tag;
  wire tp_dop_dirty;
  reg rg_mt_valid;
  reg [1:0] rg_mt_op;
  reg [SET_W-1:0] rg_mt_set;
  reg [WAYS-1:0] rg_mt_ways;
  reg rg_mt_range;
  reg [`AKG_LINE_W-1:0] rg_mt_lo;
  reg [`AKG_LINE_W-1:0] rg_mt_hi;
  reg rg_mt_wb_claim;
  wire tp_mt_ready;
  wire tp_mt_done_valid;
  wire tp_mt_done_acted;
  wire tp_mt_done_wback;
  wire tp_mt_done_more;
  wire tp_mt_done_wait_wb;
  wire [WAY_W-1:0] tp_mt_done_way;
  wire [MSHRS-1:0] tp_mt_done_ms;
  reg dt_rt_valid;
  reg [SET_W-1:0] dt_rt_set;
  reg [WAY_W-1:0] dt_rt_way;
  reg [TAG_W-1:0] dt_rt_tag;
  reg dt_rt_any;
  reg dt_rt_room;
  wire tp_rt_ready;
  wire tp_rt_done_valid;
  wire tp_rt_done_retry;
  wire tp_rt_done_wb;
  reg wb_fail_valid;
  reg [`AKG_LINE_W-1:0] wb_fail_line;
  reg [3:0] rg_flt_clear;
  reg rg_flt_ovf_clear;
  wire [3:0] tp_flt_valid;
  wire [4*`AKG_LINE_W-1:0] tp_flt_line;
  wire tp_flt_ovf;
  wire [`AKG_LINE_W-1:0] tp_flt_drop_line;
  wire tp_evt_valid;
  wire [`AKG_PART_W-1:0] tp_evt_part;
  wire tp_evt_hit;
  wire tp_evt_evict;
  wire tp_evt_wback;
  wire tp_tag_err_valid;
  wire [`AKG_ERR_W-1:0] tp_tag_err_code;
  wire [`AKG_ADDR_W-1:0] tp_tag_err_addr;
  wire tp_state_err_valid;
  wire [`AKG_ERR_W-1:0] tp_state_err_code;
  wire [`AKG_ADDR_W-1:0] tp_state_err_addr;
  wire tp_flt_err_valid;
  wire [`AKG_ERR_W-1:0] tp_flt_err_code;
  wire [`AKG_ADDR_W-1:0] tp_flt_err_addr;

  assign ms_cmt_promote = ms_promote_vec[tp_fill_cmt_idx];
  assign ms_cmt_ntgt = ms_ntgt_vec[tp_fill_cmt_idx*3+:3];

  akg_tagpipe #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_op_valid(fe_op_valid),
      .fe_op_qid(fe_op_qid),
      .fe_op_write(fe_op_write),
      .fe_op_line(fe_op_line),
      .fe_op_part(fe_op_part),
      .fe_op_alloc_part(fe_op_alloc_part),
      .fe_op_stash(fe_op_stash),
      .fe_op_slot(fe_op_slot),
      .fe_op_half(fe_op_half),
      .fe_op_half_full(fe_op_half_full),
      .fe_kill(fe_kill),
      .tp_op_ready(tp_op_ready),
      .tp_cmt_valid(tp_cmt_valid),
      .tp_cmt_qid(tp_cmt_qid),
      .tp_cmt_replay(tp_cmt_replay),
      .tp_cmt_park(tp_cmt_park),
      .tp_unpark(tp_unpark),
      .tp_rp_rd_valid(tp_rp_rd_valid),
      .tp_rp_rd_set(tp_rp_rd_set),
      .tp_rp_t3_group_mask(tp_rp_t3_group_mask),
      .tp_rp_t3_rsv(tp_rp_t3_rsv),
      .tp_rp_t3_dirty(tp_rp_t3_dirty),
      .rp_t3_victim_valid(rp_t3_victim_valid),
      .rp_t3_victim_way(rp_t3_victim_way),
      .rp_t3_victim_dirty(rp_t3_victim_dirty),
      .rp_t3_err(rp_t3_err),
      .tp_rp_upd_valid(tp_rp_upd_valid),
      .tp_rp_upd_promote(tp_rp_upd_promote),
      .tp_rp_upd_way(tp_rp_upd_way),
      .tp_rp_upd_alloc(tp_rp_upd_alloc),
      .rp_init_done(rp_init_done),
      .tp_t1_valid(tp_t1_valid),
      .tp_t1_line(tp_t1_line),
      .ms_t2_hit(ms_t2_hit),
      .ms_t2_idx(ms_t2_idx),
      .ms_t2_closed(ms_t2_closed),
      .ms_t2_full(ms_t2_full),
      .ms_t2_has_read(ms_t2_has_read),
      .ms_t2_noalloc(ms_t2_noalloc),
      .ms_t2_rsv(ms_t2_rsv),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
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
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_idx(ms_fill_idx),
      .ms_fill_line(ms_fill_line),
      .ms_fill_way(ms_fill_way),
      .ms_fill_dirty(ms_fill_dirty),
      .ms_fill_resp(ms_fill_resp),
      .ms_fill_noalloc(ms_fill_noalloc),
      .tp_fill_grant(tp_fill_grant),
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .ms_cmt_promote(ms_cmt_promote),
      .ms_cmt_ntgt(ms_cmt_ntgt),
      .wb_t2_hit(wb_t2_hit),
      .wb_t2_idx(wb_t2_idx),
      .wb_t2_fwd(wb_t2_fwd),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .tp_wb_alloc_valid(tp_wb_alloc_valid),
      .tp_wb_alloc_idx(tp_wb_alloc_idx),
      .tp_wb_alloc_line(tp_wb_alloc_line),
      .tp_wb_alloc_wthru(tp_wb_alloc_wthru),
      .tp_wb_alloc_slot(tp_wb_alloc_slot),
      .tp_dop_valid(tp_dop_valid),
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
      .dt_hold_req(dt_hold_req),
      .tp_init_done(tp_init_done),
      .rg_gmask(rg_gmask),
      .rg_mt_valid(rg_mt_valid),
      .rg_mt_op(rg_mt_op),
      .rg_mt_set(rg_mt_set),
      .rg_mt_ways(rg_mt_ways),
      .rg_mt_range(rg_mt_range),
      .rg_mt_lo(rg_mt_lo),
      .rg_mt_hi(rg_mt_hi),
      .rg_mt_wb_claim(rg_mt_wb_claim),
      .tp_mt_ready(tp_mt_ready),
      .tp_mt_done_valid(tp_mt_done_valid),
      .tp_mt_done_acted(tp_mt_done_acted),
      .tp_mt_done_wback(tp_mt_done_wback),
      .tp_mt_done_more(tp_mt_done_more),
      .tp_mt_done_wait_wb(tp_mt_done_wait_wb),
      .tp_mt_done_way(tp_mt_done_way),
      .tp_mt_done_ms(tp_mt_done_ms),
      .dt_rt_valid(dt_rt_valid),
      .dt_rt_set(dt_rt_set),
      .dt_rt_way(dt_rt_way),
      .dt_rt_tag(dt_rt_tag),
      .dt_rt_any(dt_rt_any),
      .dt_rt_room(dt_rt_room),
      .tp_rt_ready(tp_rt_ready),
      .tp_rt_done_valid(tp_rt_done_valid),
      .tp_rt_done_retry(tp_rt_done_retry),
      .tp_rt_done_wb(tp_rt_done_wb),
      .wb_fail_valid(wb_fail_valid),
      .wb_fail_line(wb_fail_line),
      .rg_flt_clear(rg_flt_clear),
      .rg_flt_ovf_clear(rg_flt_ovf_clear),
      .tp_flt_valid(tp_flt_valid),
      .tp_flt_line(tp_flt_line),
      .tp_flt_ovf(tp_flt_ovf),
      .tp_flt_drop_line(tp_flt_drop_line),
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

  // Report a mismatch
  task automatic fail(input string msg);
    failed++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (failed >= 20) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "too many failures");
    end
  endtask

  task automatic check(input bit ok, input string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  // Model the SECDED code independently
  // Data bit i sits at the i-th codeword position that is not a power of two, counting from 3.
  function automatic int code_pos(input int index);
    int p;
    int count;
    p = 2;
    count = -1;
    while (count < index) begin
      p++;
      if ((p & (p - 1)) != 0) count++;
    end
    return p;
  endfunction

  function automatic bit [CHK_W-1:0] model_check(input bit [ENTRY_W-1:0] data);
    bit [CHK_W-2:0] ham;
    ham = '0;
    for (int i = 0; i < ENTRY_W; i++) if (data[i]) ham ^= (CHK_W - 1)'(code_pos(i));
    return {^{data, ham}, ham};
  endfunction

  // Tag model
  typedef struct {
    bit valid;
    bit dirty;
    longint tag;
    bit ce;
    bit ue;
  } tag_t;

  tag_t mtag[SETS][WAYS];

  // Stub MSHR
  typedef struct {
    bit active;
    longint line;
    int way;
    bit noalloc;
    bit closed;
    int ntgt;
    bit has_read;
    bit has_write;
    bit dirty_t0;
    longint granted_at;
    longint ready_at;
    bit [1:0] resp;
  } mshr_t;

  mshr_t ms[MSHRS];

  // Stub write-back buffer
  typedef struct {
    bit active;
    longint line;
    bit wthru;
    longint data_at;
    longint free_at;
  } wbuf_t;

  // Lines whose MSHR or write-back entry freed lately, for the replay check
  longint freed_line[$];
  longint freed_cycle[$];

  wbuf_t wb[WBUFS];

  // Front ops
  typedef struct {
    int qid;
    bit write;
    longint line;
    int part;
    int apart;
    bit stash;
    int slot;
    bit [1:0] half;
    bit [1:0] hfull;
    bit kill;
  } op_t;

  typedef struct {
    op_t op;
    longint accepted;
    bit flt_hit;
    bit flt_ovf;
  } flight_t;

  // Failed-line table model
  longint flt_line[4];
  bit [3:0] flt_valid = '0;
  bit flt_ovf = 0;
  longint flt_drop = 0;
  longint exp_flt_err[$];
  int n_flt_resp = 0;
  int n_flt_drop = 0;

  // Maintenance steps and retires
  typedef struct {
    int op;
    int set;
    bit [WAYS-1:0] ways;
    bit range;
    longint lo;
    longint hi;
  } step_t;

  typedef struct {
    int set;
    int way;
    longint tag;
    bit any;
  } retire_t;

  step_t step_offer;
  retire_t rt_offer;
  bit step_busy = 0;
  bit rt_busy = 0;
  bit rt_again = 0;
  bit rt_claim = 0;
  int n_rt_claim_wait = 0;
  int sys_pct = 0;
  int room_pct = 0;
  bit room_low_recent = 0;
  int n_room_low = 0;
  int claim_pct = 0;
  int fill_set_q[$];
  longint fill_cycle_q[$];
  int n_step = 0;
  int n_step_acted = 0;
  int n_step_wback = 0;
  int n_step_wait = 0;
  int n_step_more = 0;
  int n_step_ms = 0;
  int n_rt = 0;
  bit debug = 0;
  int n_rt_acted = 0;
  int n_rt_wback = 0;
  int n_rt_retry = 0;

  op_t oq[$];
  flight_t inflight[$];
  int issue_idx = 0;
  bit parked = 0;
  bit unpark_seen = 0;
  bit [QDEPTH-1:0] qid_busy = '0;
  bit single_mode = 1;
  bit stop_issue = 0;
  int fill_err_pct = 0;
  int kill_pct = 0;
  int hold_pct = 0;
  int write_pct = 40;
  int rrc = 0;
  int group_bottom[GROUPS];
  longint no_grant_until = 0;

  // Outcome counts
  int n_commit = 0;
  int n_replay = 0;
  int n_park = 0;
  int n_hit = 0;
  int n_merge = 0;
  int n_fwd = 0;
  int n_alloc = 0;
  int n_noalloc = 0;
  int n_wthru = 0;
  int n_resp = 0;
  int n_kill = 0;
  int n_fill = 0;
  int n_fill_err = 0;
  int exp_evt[PARTS][4];
  int got_evt[PARTS][4];
  int exp_err[$];
  bit state_err_at[longint];
  int state_err_pct = 0;
  int n_state_err = 0;
  int got_err[$];
  bit [WAYS-1:0] t3_rsv_last = '0;
  int n_fill_race = 0;
  int n_fill_race_alloc = 0;
  int n_wb_write_hold = 0;
  bit wb_slow = 0;

  // Pack an error event for comparison
  function automatic int err_key(input int code, input int set, input int way);
    return (code << 16) | (set << 8) | way;
  endfunction

  // Return the model's reserved ways of a set
  function automatic bit [WAYS-1:0] model_rsv(input int set);
    bit [WAYS-1:0] r;
    r = '0;
    for (int m = 0; m < MSHRS; m++)
      if (ms[m].active && !ms[m].noalloc && (ms[m].line % SETS == set)) r[ms[m].way] = 1'b1;
    return r;
  endfunction

  function automatic int find_mshr(input longint line);
    for (int m = 0; m < MSHRS; m++) if (ms[m].active && ms[m].line == line) return m;
    return -1;
  endfunction

  function automatic int find_wbuf(input longint line);
    for (int b = 0; b < WBUFS; b++) if (wb[b].active && wb[b].line == line) return b;
    return -1;
  endfunction

  // Pick the bottom way of the first permitted group whose bottom is free
  always @* begin
    rp_t3_victim_valid = 1'b0;
    rp_t3_victim_way   = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      int g;
      int v;
      g = (rrc + i) % GROUPS;
      v = 4 * g + group_bottom[g];
      if (tp_rp_t3_group_mask[g] && !tp_rp_t3_rsv[v]) begin
        rp_t3_victim_valid = 1'b1;
        rp_t3_victim_way   = v[WAY_W-1:0];
      end
    end
  end

  // A single op may replay only on a resource or an entry holding its line
  function automatic bit replay_reason(input op_t o);
    int busy;
    busy = 0;
    for (int b = 0; b < WBUFS; b++) busy += wb[b].active;
    foreach (freed_line[i]) if (freed_line[i] == o.line) return 1;
    return find_wbuf(o.line) >= 0 || find_mshr(o.line) >= 0 || busy == WBUFS || rg_mt_wb_claim ||
        rt_claim || room_low_recent || !dt_rt_room;
  endfunction

  // Build a random op
  function automatic op_t new_op(input int qid);
    op_t o;
    o.qid = qid;
    o.write = ($urandom_range(99) < write_pct);
    o.line = longint'($urandom_range(TAGS_USED - 1)) * SETS + $urandom_range(SETS_USED - 1);
    o.part = $urandom_range(PARTS - 1);
    o.stash = o.write && ($urandom_range(9) == 0);
    o.apart = o.stash ? $urandom_range(PARTS - 1) : o.part;
    o.slot = $urandom_range(63);
    o.half = o.write ? 2'($urandom_range(1, 3)) : 2'b11;
    o.hfull = o.write && ($urandom_range(3) == 0) ? 2'b11 : 2'b00;
    o.kill = ($urandom_range(99) < kill_pct);
    return o;
  endfunction

  function automatic int free_qid();
    for (int q = 0; q < QDEPTH; q++) if (!qid_busy[q]) return q;
    return -1;
  endfunction

  // Check a front op that commits
  task automatic check_commit(input op_t o, input longint accepted, input bit seen_flt,
                              input bit seen_ovf);
    int set;
    longint tag;
    int hitw;
    int b;
    int m;
    int uew;
    int cew;
    bit [WAYS-1:0] rsv;
    string who;
    if (debug) $display("[%0d] commit qid %0d line %0h write %0d dut hit %0d fwd %0d merge %0d resp %0d alloc %0d noalloc %0d wthru %0d flt %0d/%0d dop %0d kind %0d way %0d", cycle, o.qid, o.line, o.write, dut.t4_hit, dut.u_lookup.u_commit.t4_fwd, dut.u_lookup.u_commit.t4_merge, dut.u_lookup.u_commit.t4_resp, dut.u_lookup.u_commit.t4_alloc, dut.u_lookup.u_commit.t4_noalloc, dut.u_lookup.u_commit.t4_wthru, seen_flt, seen_ovf, tp_dop_valid, tp_dop_kind, tp_dop_way);
    set  = o.line % SETS;
    tag  = o.line / SETS;
    rsv  = model_rsv(set);
    hitw = -1;
    uew  = -1;
    cew  = -1;
    who  = $sformatf("op qid %0d line %0h %s", o.qid, o.line, o.write ? "write" : "read");
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!rsv[w] && mtag[set][w].ue) uew = w;
      if (!rsv[w] && mtag[set][w].ce && !mtag[set][w].ue) cew = w;
      if (!rsv[w] && !mtag[set][w].ue && mtag[set][w].valid && mtag[set][w].tag == tag) hitw = w;
    end
    b = find_wbuf(o.line);
    m = find_mshr(o.line);
    if (b < 0 && tp_dop_valid && tp_dop_kind == `AKG_DOP_FWD && !wb[tp_dop_wbuf].active &&
        wb[tp_dop_wbuf].line == o.line && cycle <= wb[tp_dop_wbuf].free_at + 3)
      b = tp_dop_wbuf;
    n_commit++;
    if (o.kill) begin
      n_kill++;
      check(!tp_dop_valid && !tp_ms_alloc_valid && !tp_ms_merge_valid && !tp_wb_alloc_valid &&
                !tp_rp_upd_valid, {who, ": killed op had side effects"});
      return;
    end
    check(tp_rp_upd_valid, {who, ": no state update"});

    // Expect the pending-way mask at T3 to hold exactly the ways still reserved at T4
    check(t3_rsv_last == rsv, {who, $sformatf(": reserved ways %b at T3, expected %b", t3_rsv_last, rsv)});
    if (fill_in_window(set)) begin
      n_fill_race++;
      if (tp_ms_alloc_valid && !tp_ms_alloc_noalloc) n_fill_race_alloc++;
    end

    // Expect the outcome from the model
    if (seen_flt || (seen_ovf && hitw < 0)) begin
      n_flt_resp++;
      exp_evt[o.part][`AKG_EVT_MISS]++;
      check(tp_dop_valid && tp_dop_kind == `AKG_DOP_RESP && tp_dop_resp == `AKG_RESP_SLVERR &&
                tp_dop_write == o.write && !tp_ms_alloc_valid && !tp_ms_merge_valid &&
                !tp_wb_alloc_valid && !tp_rp_upd_promote && !tp_rp_upd_alloc,
            {who, seen_flt ? ": expected SLVERR for a failed line" : ": expected SLVERR after overflow"});
      if (state_err_at.exists(accepted + 3)) begin
        exp_err.push_back(err_key(`AKG_ERR_STATE, set, 0));
        n_state_err++;
      end
      return;
    end else if (hitw >= 0) begin
      check(!(o.write && b >= 0), {who, ": write hit a line that a write-back entry holds"});
      n_hit++;
      exp_evt[o.part][`AKG_EVT_HIT]++;
      check(tp_dop_valid && tp_dop_kind == (o.write ? `AKG_DOP_WRITE : `AKG_DOP_READ) &&
                tp_dop_way == hitw && tp_dop_set == set && tp_dop_slot == o.slot &&
                tp_dop_tag == TAG_W'(tag) && tp_dop_dirty == mtag[set][hitw].dirty,
            {who, $sformatf(": expected hit in way %0d", hitw)});
      check(tp_rp_upd_promote && tp_rp_upd_way == hitw && !tp_rp_upd_alloc,
            {who, ": hit not promoted"});
      if (o.write) begin
        mtag[set][hitw].dirty = 1'b1;
        if (no_grant_until < cycle + 1) no_grant_until = cycle + 1;
      end
    end else if (b >= 0) begin
      n_fwd++;
      exp_evt[o.part][`AKG_EVT_MISS]++;
      check(!o.write && !wb[b].wthru && cycle >= wb[b].data_at + 2,
            {who, ": committed against a write-back entry without forwarding"});
      check(tp_dop_valid && tp_dop_kind == `AKG_DOP_FWD && tp_dop_wbuf == b,
            {who, ": expected a forward"});
    end else if (m >= 0) begin
      n_merge++;
      exp_evt[o.part][`AKG_EVT_MISS]++;
      check(!ms[m].closed && ms[m].ntgt < 4 && !(o.write && ms[m].has_read),
            {who, ": merged into an entry that refuses merges"});
      check(tp_ms_merge_valid && tp_ms_merge_idx == m && tp_ms_merge_write == o.write &&
                tp_ms_merge_slot == o.slot && !tp_dop_valid, {who, ": expected a merge"});
    end else if (uew >= 0) begin
      n_resp++;
      exp_evt[o.part][`AKG_EVT_MISS]++;
      check(tp_dop_valid && tp_dop_kind == `AKG_DOP_RESP && tp_dop_resp == `AKG_RESP_SLVERR &&
                !tp_ms_alloc_valid, {who, ": expected SLVERR for a lost tag"});
    end else begin
      exp_evt[o.part][`AKG_EVT_MISS]++;
      if (tp_ms_alloc_valid && !tp_ms_alloc_noalloc) begin
        int v;
        v = tp_ms_alloc_way;
        n_alloc++;
        check(!rsv[v], {who, ": allocated a reserved way"});
        check(rg_gmask[o.apart*GROUPS+v/4], {who, ": allocated outside the partition"});
        check(tp_ms_alloc_fetch == !(o.write && o.hfull == 2'b11) &&
                  tp_ms_alloc_write == o.write && tp_ms_alloc_line == o.line &&
                  tp_rp_upd_alloc, {who, ": allocation fields"});
        if (mtag[set][v].valid) exp_evt[o.part][`AKG_EVT_EVICT]++;
        if (mtag[set][v].valid && mtag[set][v].dirty) begin
          exp_evt[o.part][`AKG_EVT_WBACK]++;
          check(tp_wb_alloc_valid && !tp_wb_alloc_wthru &&
                    tp_wb_alloc_line == mtag[set][v].tag * SETS + set && tp_dop_valid &&
                    tp_dop_kind == `AKG_DOP_EVICT && tp_dop_way == v &&
                    tp_dop_tag == TAG_W'(mtag[set][v].tag),
                {who, ": dirty victim not written back"});
        end else begin
          check(!tp_wb_alloc_valid && !tp_dop_valid, {who, ": clean victim written back"});
        end
      end else if (tp_ms_alloc_valid) begin
        n_noalloc++;
        check(!o.write && !tp_wb_alloc_valid, {who, ": non-allocating entry for a write"});
      end else begin
        n_wthru++;
        check(o.write && tp_wb_alloc_valid && tp_wb_alloc_wthru && tp_wb_alloc_line == o.line &&
                  tp_dop_valid && tp_dop_kind == `AKG_DOP_WTHRU, {who, ": expected a write-through"});
      end
    end

    // Expect the tag error repair of this op
    if (uew >= 0) begin
      exp_err.push_back(err_key(`AKG_ERR_TAG_UE, set, uew));
      mtag[set][uew] = '{default: 0};
    end else if (cew >= 0) begin
      exp_err.push_back(err_key(`AKG_ERR_TAG_CE, set, cew));
      mtag[set][cew].ce = 1'b0;
    end

    // A state error found at T3 is logged for the committing op
    if (state_err_at.exists(accepted + 3)) begin
      exp_err.push_back(err_key(`AKG_ERR_STATE, set, 0));
      n_state_err++;
    end
  endtask

  // Check a fill op that commits
  task automatic check_fill();
    int m;
    int set;
    m = tp_fill_cmt_idx;
    set = ms[m].line % SETS;
    n_fill++;
    check(ms[m].active && ms[m].closed, "fill of an entry that was not granted");
    check(tp_dop_valid && tp_dop_kind == `AKG_DOP_FILL && tp_dop_mshr == m && tp_dop_set == set &&
              tp_dop_resp == ms[m].resp && tp_dop_noalloc == ms[m].noalloc &&
              (ms[m].noalloc || tp_dop_way == ms[m].way), "fill data op");
    check(tp_rp_upd_valid && tp_rp_upd_promote == (ms[m].has_read && ms[m].resp == 2'b00 &&
                                                   !ms[m].noalloc), "fill promotion");
    if (!ms[m].noalloc) begin
      if (ms[m].resp == 2'b00) mtag[set][ms[m].way] = '{1, ms[m].dirty_t0 || ms[m].has_write,
                                                        ms[m].line / SETS, 0, 0};
      else mtag[set][ms[m].way] = '{default: 0};
    end
    if (ms[m].resp != 2'b00) n_fill_err++;
    if (!ms[m].noalloc) begin
      fill_set_q.push_back(set);
      fill_cycle_q.push_back(cycle);
    end
    if (state_err_at.exists(ms[m].granted_at + 3)) begin
      exp_err.push_back(err_key(`AKG_ERR_STATE, set, 0));
      n_state_err++;
    end
    if (ms[m].ntgt > 1 && no_grant_until < cycle + ms[m].ntgt - 1)
      no_grant_until = cycle + ms[m].ntgt - 1;
    ms[m].active = 1'b0;
    freed_line.push_back(ms[m].line);
    freed_cycle.push_back(cycle);
  endtask

  // Tell whether a fill committed in a set during the last three cycles
  function automatic bit fill_in_window(input int set);
    foreach (fill_cycle_q[i])
      if (fill_set_q[i] == set && fill_cycle_q[i] >= cycle - 3 && fill_cycle_q[i] < cycle) return 1;
    return 0;
  endfunction

  // Check a maintenance step at T4
  task automatic check_step(input step_t st);
    bit [WAYS-1:0] rsv;
    bit [WAYS-1:0] qual;
    bit [MSHRS-1:0] wait_ms;
    int pick;
    int count;
    bit needs_wb;
    string who;
    who = $sformatf("step op %0d set %0d ways %h range %0d [%0h, %0h]", st.op, st.set, st.ways,
                    st.range, st.lo, st.hi);
    n_step++;
    if (debug) $display("[%0d] %s", cycle, who);
    rsv = model_rsv(st.set);
    qual = '0;
    pick = -1;
    count = 0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      longint line;
      line = mtag[st.set][w].tag * SETS + st.set;
      if (mtag[st.set][w].valid && !mtag[st.set][w].ue && !rsv[w] && st.ways[w] &&
          (!st.range || (line >= st.lo && line <= st.hi)) && (st.op != 1 || mtag[st.set][w].dirty)) begin
        qual[w] = 1'b1;
        pick = w;
        count++;
      end
    end
    wait_ms = '0;
    for (int m = 0; m < MSHRS; m++)
      if (ms[m].active && ms[m].line % SETS == st.set &&
          (st.range ? (ms[m].line >= st.lo && ms[m].line <= st.hi) : (!ms[m].noalloc && st.ways[ms[m].way])))
        wait_ms[m] = 1'b1;
    if (wait_ms != 0) n_step_ms++;
    check(tp_mt_done_ms == wait_ms, {who, $sformatf(": MSHR mask %h, expected %h", tp_mt_done_ms, wait_ms)});
    needs_wb = pick >= 0 && mtag[st.set][pick].dirty && st.op != 2;
    if (fill_in_window(st.set)) begin
      n_step_wait++;
      check(tp_mt_done_wait_wb && !tp_mt_done_acted && !tp_wb_alloc_valid && !tp_dop_valid,
            {who, ": a fill in the set during the step must send it round again"});
    end else if (pick < 0) begin
      check(!tp_mt_done_acted && !tp_mt_done_wait_wb && !tp_mt_done_more && !tp_mt_done_wback &&
                !tp_wb_alloc_valid && !tp_dop_valid, {who, ": acted with no qualifying way"});
    end else if (needs_wb && !wb_free_valid) begin
      n_step_wait++;
      check(tp_mt_done_wait_wb && !tp_mt_done_acted && !tp_wb_alloc_valid && !tp_dop_valid,
            {who, ": expected a wait for a write-back entry"});
    end else begin
      n_step_acted++;
      if (count > 1) n_step_more++;
      check(tp_mt_done_acted && !tp_mt_done_wait_wb && tp_mt_done_wback == needs_wb &&
                tp_mt_done_more == (count > 1), {who, $sformatf(
            ": report acted %0d wback %0d more %0d, expected way %0d of %0d", tp_mt_done_acted,
            tp_mt_done_wback, tp_mt_done_more, pick, count)});
      check(tp_mt_done_way == pick, {who, $sformatf(": reported way %0d, acted on %0d", tp_mt_done_way, pick)});
      if (needs_wb) begin
        n_step_wback++;
        check(tp_wb_alloc_valid && !tp_wb_alloc_wthru &&
                  tp_wb_alloc_line == mtag[st.set][pick].tag * SETS + st.set && tp_dop_valid &&
                  tp_dop_kind == `AKG_DOP_EVICT && tp_dop_way == pick && tp_dop_set == st.set &&
                  tp_dop_tag == TAG_W'(mtag[st.set][pick].tag) && tp_dop_wbuf == tp_wb_alloc_idx,
              {who, ": dirty line not written back"});
      end else begin
        check(!tp_wb_alloc_valid && !tp_dop_valid, {who, ": clean line written back"});
      end
      if (st.op == 1) mtag[st.set][pick].dirty = 1'b0;
      else mtag[st.set][pick] = '{default: 0};
    end
  endtask

  // Check a retire at T4
  task automatic check_retire(input retire_t rt);
    bit [WAYS-1:0] rsv;
    bit ok;
    bit needs_wb;
    string who;
    who = $sformatf("retire set %0d way %0d tag %0h any %0d", rt.set, rt.way, rt.tag, rt.any);
    n_rt++;
    if (debug) $display("[%0d] %s", cycle, who);
    rsv = model_rsv(rt.set);
    ok = mtag[rt.set][rt.way].valid && !mtag[rt.set][rt.way].ue && !rsv[rt.way] &&
        (rt.any || mtag[rt.set][rt.way].tag == rt.tag);
    needs_wb = ok && mtag[rt.set][rt.way].dirty;
    if (!ok) begin
      check(!tp_rt_done_retry && !tp_wb_alloc_valid && !tp_dop_valid, {who, ": acted on another line"});
    end else if (needs_wb && !wb_free_valid) begin
      n_rt_retry++;
      check(tp_rt_done_retry && !tp_wb_alloc_valid && !tp_dop_valid, {who, ": expected a retry"});
    end else begin
      n_rt_acted++;
      check(!tp_rt_done_retry, {who, ": retried with a free entry"});
      check(tp_rt_done_wb == needs_wb, {who, ": write-back flag wrong"});
      if (needs_wb) begin
        n_rt_wback++;
        check(tp_wb_alloc_valid && !tp_wb_alloc_wthru &&
                  tp_wb_alloc_line == mtag[rt.set][rt.way].tag * SETS + rt.set && tp_dop_valid &&
                  tp_dop_kind == `AKG_DOP_EVICT && tp_dop_way == rt.way &&
                  tp_dop_tag == TAG_W'(mtag[rt.set][rt.way].tag), {who, ": dirty line not written back"});
      end else begin
        check(!tp_wb_alloc_valid && !tp_dop_valid, {who, ": written back without need"});
      end
      mtag[rt.set][rt.way] = '{default: 0};
    end
  endtask

  // Build a random step
  function automatic step_t new_step();
    step_t st;
    int kind;
    st.op = $urandom_range(1, 3);
    st.set = $urandom_range(SETS_USED - 1);
    kind = $urandom_range(2);
    st.ways = ($urandom_range(1) == 0) ? '1 : WAYS'($urandom());
    st.range = kind != 0;
    if (kind == 1) begin
      st.lo = longint'($urandom_range(TAGS_USED - 1)) * SETS + st.set;
      st.hi = st.lo;
      st.ways = '1;
    end else begin
      st.lo = longint'($urandom_range(TAGS_USED - 1)) * SETS + $urandom_range(SETS - 1);
      st.hi = st.lo + $urandom_range(8 * SETS);
    end
    return st;
  endfunction

  // Build a random retire, mostly of a line the model holds
  function automatic retire_t new_retire();
    retire_t rt;
    rt.set = $urandom_range(SETS_USED - 1);
    rt.way = $urandom_range(WAYS - 1);
    rt.tag = ($urandom_range(3) != 0) ? mtag[rt.set][rt.way].tag : $urandom_range(TAGS_USED - 1);
    rt.any = $urandom_range(4) == 0;
    return rt;
  endfunction

  // One clock of the stubs, the front and the model
  always @(posedge clk) begin
    bit cam_ms_hit;
    int cam_ms;
    int cam_wb;
    bit [WAYS-1:0] cam_rsv;
    cycle <= cycle + 1;
    if (!rst_n) begin
      fe_op_valid   <= 1'b0;
      ms_fill_valid <= 1'b0;
      ms_free_valid <= 1'b0;
      wb_free_valid <= 1'b0;
      dt_hold_req   <= 1'b0;
      rp_t3_err     <= 1'b0;
      fe_kill       <= '0;
      rg_mt_valid   <= 1'b0;
      rg_mt_wb_claim <= 1'b0;
      dt_rt_valid   <= 1'b0;
      dt_rt_room    <= 1'b1;
      wb_fail_valid <= 1'b0;
      rg_flt_clear  <= '0;
      rg_flt_ovf_clear <= 1'b0;
    end else begin
      // CAMs see commits up to the previous cycle
      cam_ms  = tp_t1_valid ? find_mshr(tp_t1_line) : -1;
      cam_wb  = tp_t1_valid ? find_wbuf(tp_t1_line) : -1;
      cam_rsv = model_rsv(tp_t1_line % SETS);

      // Check the bubble rules
      if (cycle <= no_grant_until && (tp_op_ready || tp_fill_grant || tp_mt_ready || tp_rt_ready))
        fail("T0 granted in a cycle owed as a bubble");

      // Note what the failed-line table shows ops at T1 and T3
      foreach (inflight[i]) begin
        if (inflight[i].accepted == cycle - 1) begin
          for (int e = 0; e < 4; e++)
            if (flt_valid[e] && flt_line[e] == inflight[i].op.line) inflight[i].flt_hit = 1'b1;
          if (wb_fail_valid && wb_fail_line == inflight[i].op.line) inflight[i].flt_hit = 1'b1;
        end
        if (inflight[i].accepted == cycle - 3) inflight[i].flt_ovf = flt_ovf;
      end

      // Compare the exported table, then apply clears and inserts
      for (int e = 0; e < 4; e++)
        check(tp_flt_valid[e] == flt_valid[e] &&
                  (!flt_valid[e] || tp_flt_line[e*`AKG_LINE_W+:`AKG_LINE_W] == flt_line[e]),
              $sformatf("failed-line entry %0d differs from the model", e));
      check(tp_flt_ovf == flt_ovf && (!flt_ovf || tp_flt_drop_line == flt_drop),
            "failed-line overflow differs from the model");
      begin
        bit [3:0] free;
        bit kept;
        kept = flt_ovf && !rg_flt_ovf_clear;
        flt_valid = flt_valid & ~rg_flt_clear;
        free = ~flt_valid;
        if (rg_flt_ovf_clear) flt_ovf = 0;
        if (wb_fail_valid) begin
          if (free == 0) begin
            n_flt_drop++;
            exp_flt_err.push_back(wb_fail_line);
            if (!kept) flt_drop = wb_fail_line;
            flt_ovf = 1;
          end else begin
            int lowest;
            lowest = -1;
            for (int e = 3; e >= 0; e--) if (free[e]) lowest = e;
            flt_valid[lowest] = 1'b1;
            flt_line[lowest]  = wb_fail_line;
          end
        end
      end
      if (tp_flt_err_valid) begin
        if (exp_flt_err.size() == 0) fail("unexpected FLT_OVF event");
        else
          check(tp_flt_err_code == `AKG_ERR_FLT_OVF && tp_flt_err_addr == {exp_flt_err.pop_front(), 6'd0},
                "FLT_OVF event carries the wrong line");
      end

      // Check system ops at T4
      while (fill_cycle_q.size() > 0 && fill_cycle_q[0] + 4 < cycle) begin
        void'(fill_set_q.pop_front());
        void'(fill_cycle_q.pop_front());
      end
      if (tp_mt_done_valid) begin
        check(step_busy, "step report without a step");
        check_step(step_offer);
        step_busy = 0;
      end
      if (tp_rt_done_valid) begin
        check(rt_busy, "retire report without a retire");
        check_retire(rt_offer);
        rt_busy = 0;
        rt_again = tp_rt_done_retry;
        rt_claim = tp_rt_done_retry;
      end

      // Note a fill grant and the dirty bit of its entry
      if (tp_fill_grant) begin
        int m;
        m = ms_fill_idx;
        check(ms[m].active && !ms[m].closed, "grant of a fill not requested");
        ms[m].dirty_t0 = ms[m].has_write;
        ms[m].granted_at = cycle;
      end

      // Accept the offered op
      if (tp_op_ready) begin
        check(fe_op_valid, "ready without an offer");
        inflight.push_back('{oq[issue_idx], cycle, 0, 0});
        issue_idx++;
      end

      // Commit or replay a front op
      if (tp_cmt_valid) begin
        if (oq.size() == 0 || tp_cmt_qid != oq[0].qid) fail("commit out of issue order");
        else if (inflight.size() == 0 || inflight[0].op.qid != tp_cmt_qid)
          fail("commit of an op not in flight");
        else if (tp_cmt_replay) begin
          int used;
          n_replay++;
          if (rt_claim) n_rt_claim_wait++;
          if (oq[0].write && find_wbuf(oq[0].line) >= 0) begin
            int set;
            bit [WAYS-1:0] rsv;
            set = oq[0].line % SETS;
            rsv = model_rsv(set);
            for (int w = 0; w < WAYS; w++)
              if (!rsv[w] && mtag[set][w].valid && !mtag[set][w].ue &&
                  mtag[set][w].tag == oq[0].line / SETS)
                n_wb_write_hold++;
          end
          used = 0;
          for (int m = 0; m < MSHRS; m++) used += ms[m].active;
          if (single_mode)
            check(replay_reason(oq[0]) || used == MSHRS, $sformatf(
                  "single op line %0h replayed without a reason (plan %0d fill %0d)", oq[0].line,
                  dut.u_lookup.u_commit.t4_replay, dut.u_lookup.u_commit.t4_fill_hazard));
          if (tp_cmt_park) begin
            n_park++;
            check(used == MSHRS, "park with a free MSHR");
            parked = 1'b1;
            unpark_seen = tp_unpark;
          end
          check(!tp_ms_alloc_valid && !tp_ms_merge_valid && !tp_wb_alloc_valid && !tp_dop_valid &&
                    !tp_rp_upd_valid, "replayed op had side effects");
          inflight.delete();
          issue_idx = 0;
        end else begin
          check_commit(oq[0], inflight[0].accepted, inflight[0].flt_hit, inflight[0].flt_ovf);
          qid_busy[oq[0].qid] = 1'b0;
          void'(oq.pop_front());
          void'(inflight.pop_front());
          issue_idx--;
        end
      end
      if (tp_unpark) unpark_seen = 1'b1;
      if (parked && unpark_seen) parked = 1'b0;
      if (tp_fill_cmt_valid) check_fill();

      // A merge in the grant cycle still joins the entry, so close it after the commit
      if (tp_fill_grant) ms[ms_fill_idx].closed = 1'b1;

      // Apply allocations and merges to the stubs
      if (tp_ms_alloc_valid) begin
        int m;
        m = tp_ms_alloc_idx;
        check(!ms[m].active, "allocation of a busy MSHR");
        ms[m] = '{1, tp_ms_alloc_line, tp_ms_alloc_way, tp_ms_alloc_noalloc, 0, 1,
                  !tp_ms_alloc_write, tp_ms_alloc_write, 0, 0,
                  cycle + (tp_ms_alloc_fetch ? $urandom_range(4, 30) : 2),
                  ($urandom_range(99) < fill_err_pct) ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY};
      end
      if (tp_ms_merge_valid) begin
        int m;
        m = tp_ms_merge_idx;
        check(ms[m].active && ms[m].ntgt < 4, "merge into a full or free MSHR");
        ms[m].ntgt++;
        if (tp_ms_merge_write) ms[m].has_write = 1'b1;
        else ms[m].has_read = 1'b1;
      end
      if (tp_wb_alloc_valid) begin
        int b;
        b = tp_wb_alloc_idx;
        check(!wb[b].active, "allocation of a busy write-back entry");
        wb[b] = '{1, tp_wb_alloc_line, tp_wb_alloc_wthru, cycle + 3,
                  cycle + (wb_slow ? 200 : $urandom_range(8, 40))};
      end
      if (tp_rp_upd_alloc) begin
        group_bottom[tp_ms_alloc_way/4] <= (group_bottom[tp_ms_alloc_way/4] + 1) % 4;
        rrc <= (rrc + 1) % GROUPS;
      end

      // Free write-back entries on their B response
      for (int b = 0; b < WBUFS; b++)
        if (wb[b].active && cycle >= wb[b].free_at) begin
          wb[b].active = 0;
          freed_line.push_back(wb[b].line);
          freed_cycle.push_back(cycle);
        end
      while (freed_cycle.size() > 0 && freed_cycle[0] + 8 < cycle) begin
        void'(freed_line.pop_front());
        void'(freed_cycle.pop_front());
      end

      // Collect events, tag errors ahead of state errors of the same commit
      if (tp_evt_valid) begin
        got_evt[tp_evt_part][tp_evt_hit ? `AKG_EVT_HIT : `AKG_EVT_MISS]++;
        if (tp_evt_evict) got_evt[tp_evt_part][`AKG_EVT_EVICT]++;
        if (tp_evt_wback) got_evt[tp_evt_part][`AKG_EVT_WBACK]++;
      end
      check(!((tp_evt_evict || tp_evt_wback) && (!tp_evt_valid || tp_evt_hit)) &&
                !(tp_evt_wback && !tp_evt_evict), "eviction counted without an allocating miss");
      if (tp_tag_err_valid)
        got_err.push_back(err_key(tp_tag_err_code, tp_tag_err_addr[6+:SET_W],
                                  tp_tag_err_addr[6+SET_W+:WAY_W]));
      if (tp_state_err_valid) begin
        check(tp_state_err_code == `AKG_ERR_STATE, "state error source carries another class");
        got_err.push_back(err_key(tp_state_err_code, tp_state_err_addr[6+:SET_W],
                                  tp_state_err_addr[6+SET_W+:WAY_W]));
      end

      // Drive the CAM results for the T1 op
      ms_t2_hit      <= cam_ms >= 0;
      ms_t2_idx      <= (cam_ms >= 0) ? cam_ms[MSHR_W-1:0] : '0;
      ms_t2_closed   <= (cam_ms >= 0) && ms[cam_ms].closed;
      ms_t2_full     <= (cam_ms >= 0) && ms[cam_ms].ntgt >= 4;
      ms_t2_has_read <= (cam_ms >= 0) && ms[cam_ms].has_read;
      ms_t2_noalloc  <= (cam_ms >= 0) && ms[cam_ms].noalloc;
      ms_t2_rsv      <= cam_rsv;
      wb_t2_hit      <= cam_wb >= 0;
      wb_t2_idx      <= (cam_wb >= 0) ? cam_wb[WBUF_W-1:0] : '0;
      wb_t2_fwd      <= (cam_wb >= 0) && !wb[cam_wb].wthru && cycle >= wb[cam_wb].data_at;

      // Present free entries and the next fill
      ms_free_valid <= 1'b0;
      for (int m = MSHRS - 1; m >= 0; m--)
        if (!ms[m].active) begin
          ms_free_valid <= 1'b1;
          ms_free_idx   <= m[MSHR_W-1:0];
        end
      wb_free_valid <= 1'b0;
      for (int b = WBUFS - 1; b >= 0; b--)
        if (!wb[b].active) begin
          wb_free_valid <= 1'b1;
          wb_free_idx   <= b[WBUF_W-1:0];
        end
      ms_fill_valid <= 1'b0;
      for (int m = MSHRS - 1; m >= 0; m--)
        if (ms[m].active && !ms[m].closed && cycle + 1 >= ms[m].ready_at) begin
          ms_fill_valid   <= 1'b1;
          ms_fill_idx     <= m[MSHR_W-1:0];
          ms_fill_line    <= ms[m].line;
          ms_fill_way     <= ms[m].way[WAY_W-1:0];
          ms_fill_dirty   <= ms[m].has_write;
          ms_fill_resp    <= ms[m].resp;
          ms_fill_noalloc <= ms[m].noalloc;
        end
      for (int m = 0; m < MSHRS; m++) begin
        ms_promote_vec[m]     <= ms[m].has_read;
        ms_ntgt_vec[m*3+:3] <= 3'(ms[m].ntgt);
      end

      // Offer maintenance steps and retires
      if (tp_mt_ready) rg_mt_valid <= 1'b0;
      if (tp_rt_ready) dt_rt_valid <= 1'b0;
      if (!step_busy && !stop_issue && $urandom_range(99) < sys_pct) begin
        step_offer = new_step();
        step_busy = 1;
        rg_mt_valid <= 1'b1;
        rg_mt_op    <= step_offer.op[1:0];
        rg_mt_set   <= step_offer.set[SET_W-1:0];
        rg_mt_ways  <= step_offer.ways;
        rg_mt_range <= step_offer.range;
        rg_mt_lo    <= step_offer.lo;
        rg_mt_hi    <= step_offer.hi;
      end
      if (!rt_busy && (rt_again || (!stop_issue && $urandom_range(99) < sys_pct))) begin
        if (!rt_again) rt_offer = new_retire();
        rt_again = 0;
        rt_busy = 1;
        dt_rt_valid <= 1'b1;
        dt_rt_set   <= rt_offer.set[SET_W-1:0];
        dt_rt_way   <= rt_offer.way[WAY_W-1:0];
        dt_rt_tag   <= TAG_W'(rt_offer.tag);
        dt_rt_any   <= rt_offer.any;
      end
      if ($urandom_range(99) < 5) rg_mt_wb_claim <= $urandom_range(99) < claim_pct;

      // Take the retire room away now and then
      room_low_recent = !dt_rt_room;
      if ($urandom_range(99) < 10) dt_rt_room <= $urandom_range(99) >= room_pct;
      if (!dt_rt_room) n_room_low++;

      // Keep the reserved ways of the op at T3 for its commit
      t3_rsv_last = tp_rp_t3_rsv;

      // Data hold requests and state errors at T3
      dt_hold_req <= ($urandom_range(99) < hold_pct);
      begin
        bit e;
        e = ($urandom_range(99) < state_err_pct);
        rp_t3_err <= e;
        if (e) state_err_at[cycle+1] = 1'b1;
      end

      // Create ops and offer the next one
      if (!stop_issue && oq.size() < 12 && free_qid() >= 0 && $urandom_range(3) != 0) begin
        op_t o;
        o = new_op(free_qid());
        qid_busy[o.qid] = 1'b1;
        oq.push_back(o);
      end
      begin
        bit offer;
        offer = issue_idx < oq.size() && !parked;
        if (single_mode) offer = offer && issue_idx == 0 && inflight.size() == 0 && oq.size() > 0;
        fe_op_valid <= offer;
        if (offer) begin
          op_t o;
          o = oq[issue_idx];
          fe_op_qid        <= o.qid[`AKG_QID_W-1:0];
          fe_op_write      <= o.write;
          fe_op_line       <= o.line;
          fe_op_part       <= o.part[`AKG_PART_W-1:0];
          fe_op_alloc_part <= o.apart[`AKG_PART_W-1:0];
          fe_op_stash      <= o.stash;
          fe_op_slot       <= o.slot[`AKG_SLOT_W-1:0];
          fe_op_half       <= o.half;
          fe_op_half_full  <= o.hfull;
        end
      end
      begin
        bit [QDEPTH-1:0] k;
        k = '0;
        foreach (oq[i]) if (oq[i].kill) k[oq[i].qid] = 1'b1;
        fe_kill <= k;
      end
    end
  end

  // Tag RAM access by way
  function automatic bit [ROW_W-1:0] peek_row(input int way, input int set);
    case (way)
      0: return dut.u_array.g_way[0].u_ram.peek(set);
      1: return dut.u_array.g_way[1].u_ram.peek(set);
      2: return dut.u_array.g_way[2].u_ram.peek(set);
      3: return dut.u_array.g_way[3].u_ram.peek(set);
      4: return dut.u_array.g_way[4].u_ram.peek(set);
      5: return dut.u_array.g_way[5].u_ram.peek(set);
      6: return dut.u_array.g_way[6].u_ram.peek(set);
      default: return dut.u_array.g_way[7].u_ram.peek(set);
    endcase
  endfunction

  task automatic flip(input int way, input int set, input int bit_index);
    case (way)
      0: dut.u_array.g_way[0].u_ram.flip_bit(set, bit_index);
      1: dut.u_array.g_way[1].u_ram.flip_bit(set, bit_index);
      2: dut.u_array.g_way[2].u_ram.flip_bit(set, bit_index);
      3: dut.u_array.g_way[3].u_ram.flip_bit(set, bit_index);
      4: dut.u_array.g_way[4].u_ram.flip_bit(set, bit_index);
      5: dut.u_array.g_way[5].u_ram.flip_bit(set, bit_index);
      6: dut.u_array.g_way[6].u_ram.flip_bit(set, bit_index);
      default: dut.u_array.g_way[7].u_ram.flip_bit(set, bit_index);
    endcase
  endtask

  // Compare every tag RAM row with the model
  task automatic compare_tags(input string when);
    int bad;
    bad = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        bit [ROW_W-1:0] row;
        bit [ENTRY_W-1:0] e;
        bit [ENTRY_W-1:0] want;
        row  = peek_row(w, s);
        e    = row[ENTRY_W-1:0];
        want = mtag[s][w].valid ? {mtag[s][w].dirty, 1'b1, TAG_W'(mtag[s][w].tag)} : '0;
        if (row[COPY_W-1:0] != row[ROW_W-1:COPY_W] || row[COPY_W-1:ENTRY_W] != model_check(e)) begin
          if (!mtag[s][w].ce && !mtag[s][w].ue) bad++;
        end else if (e[ENTRY_W-2] != want[ENTRY_W-2] || (want[ENTRY_W-2] && e != want)) begin
          bad++;
          $display("  set %0d way %0d: RAM %h model %h", s, w, e, want);
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d tag RAM rows differ from the model", when, bad));
    $display("[%0d] tag RAM compared with the model %s: %0d rows differ", cycle, when, bad);
  endtask

  // Wait for every op and every MSHR to finish
  task automatic drain();
    stop_issue = 1;
    while (oq.size() != 0 || ms[0].active || ms[1].active || ms[2].active || ms[3].active ||
           wb[0].active || wb[1].active || step_busy || rt_busy)
      @(posedge clk);
    repeat (8) @(posedge clk);
    stop_issue = 0;
  endtask

  // Wait for every MSHR and write-back entry to free, issuing nothing new
  task automatic wait_idle();
    while (oq.size() != 0 || ms[0].active || ms[1].active || ms[2].active || ms[3].active ||
           wb[0].active || wb[1].active)
      @(posedge clk);
  endtask

  // Run a fixed number of commits
  task automatic run_ops(input int count);
    int target;
    target = n_commit + count;
    while (n_commit < target) @(posedge clk);
  endtask

  // Find a valid line in the model
  function automatic int find_valid(input int set, input int skip);
    for (int w = 0; w < WAYS; w++) if (mtag[set][w].valid && w != skip) return w;
    return -1;
  endfunction

  // Offer one op from the test and wait for its commit
  task automatic directed(input bit write, input longint line);
    op_t o;
    int target;
    o = new_op(free_qid());
    o.write = write;
    o.line = line;
    o.kill = 0;
    o.stash = 0;
    o.apart = o.part;
    qid_busy[o.qid] = 1'b1;
    oq.push_back(o);
    target = n_commit + 1;
    while (n_commit < target) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // Pulse one failed write-back
  task automatic flt_insert(input longint line);
    wb_fail_valid <= 1'b1;
    wb_fail_line  <= line;
    @(posedge clk);
    wb_fail_valid <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Offer one op and insert its line while the op is at T1
  task automatic directed_insert_at_t1(input bit write, input longint line);
    op_t o;
    int target;
    o = new_op(free_qid());
    o.write = write;
    o.line = line;
    o.kill = 0;
    o.stash = 0;
    o.apart = o.part;
    qid_busy[o.qid] = 1'b1;
    oq.push_back(o);
    target = n_commit + 1;
    do @(posedge clk); while (!(tp_op_ready && fe_op_line == line));
    wb_fail_valid <= 1'b1;
    wb_fail_line  <= line;
    @(posedge clk);
    wb_fail_valid <= 1'b0;
    while (n_commit < target) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // Compare error events
  task automatic compare_errors(input string when);
    check(exp_err.size() == got_err.size(), $sformatf(
          "%s: %0d tag error events expected (%p), %0d seen (%p)", when, exp_err.size(), exp_err,
          got_err.size(), got_err));
    foreach (exp_err[i])
      if (i < got_err.size())
        check(exp_err[i] == got_err[i], $sformatf(
              "%s: error event %0d is %h, expected %h", when, i, got_err[i], exp_err[i]));
    $display("[%0d] %s: %0d tag error events as expected", cycle, when, got_err.size());
    exp_err.delete();
    got_err.delete();
  endtask

  initial begin
    debug = $test$plusargs("DEBUG");
    rp_init_done = 1'b0;
    rg_gmask = '1;
    for (int m = 0; m < MSHRS; m++) ms[m] = '{default: 0};
    for (int b = 0; b < WBUFS; b++) wb[b] = '{default: 0};
    for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) mtag[s][w] = '{default: 0};
    for (int g = 0; g < GROUPS; g++) group_bottom[g] = 0;
    for (int p = 0; p < PARTS; p++) for (int k = 0; k < 4; k++) begin
      exp_evt[p][k] = 0;
      got_evt[p][k] = 0;
    end
    stop_issue = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Finish the replacement state after the tag walk
    repeat (SETS + 8) @(posedge clk);
    check(!tp_init_done, "init done while the replacement state is still initializing");
    rp_init_done <= 1'b1;

    // Initialization walk
    $display("[%0d] waiting for the tag walk", cycle);
    while (!tp_init_done) @(posedge clk);
    check(cycle >= SETS, "init done before the walk could finish");
    compare_tags("after the walk");

    // Single-outstanding misses, hits and evictions
    $display("[%0d] phase 1: one op at a time", cycle);
    single_mode = 1;
    stop_issue = 0;
    run_ops(300);
    drain();
    compare_tags("after phase 1");
    compare_errors("phase 1");

    // Tag errors, one op at a time
    $display("[%0d] phase 2: tag errors", cycle);
    stop_issue = 1;
    begin
      int s;
      int w;
      int w2;
      s = 3;
      w = find_valid(s, -1);
      if (w < 0) fail("no valid line for the error test");
      else begin
        // One bit in copy 0, then a double error in copy 1
        flip(w, s, 2);
        mtag[s][w].ce = 1;
        directed(0, mtag[s][w].tag * SETS + s);
        flip(w, s, COPY_W + 1);
        flip(w, s, COPY_W + 5);
        mtag[s][w].ce = 1;
        directed(1, mtag[s][w].tag * SETS + s);
        compare_errors("correctable tag errors");
        compare_tags("after correctable tag errors");

        // Double errors in both copies, hit elsewhere in the set
        w2 = find_valid(s, w);
        if (w2 >= 0) begin
          flip(w2, s, 0);
          flip(w2, s, 1);
          flip(w2, s, COPY_W + 3);
          flip(w2, s, COPY_W + 4);
          mtag[s][w2].ue = 1;
          directed(0, mtag[s][w].tag * SETS + s);
          compare_errors("uncorrectable tag error beside a hit");
        end

        // Double errors in both copies, then a miss in that set
        flip(w, s, 0);
        flip(w, s, 7);
        flip(w, s, COPY_W + 2);
        flip(w, s, COPY_W + 9);
        mtag[s][w].ue = 1;
        directed(0, longint'(TAGS_USED + 3) * SETS + s);
        compare_errors("uncorrectable tag error on a miss");
        drain();
        compare_tags("after uncorrectable tag errors");
      end

      // Errors in three ways of one set give one event per lookup, the worst class first
      stop_issue = 1;
      s = 4;
      w = find_valid(s, -1);
      w2 = (w >= 0) ? find_valid(s, w) : -1;
      if (w2 < 0) fail("no two valid lines for the per-lookup error test");
      else begin
        int events_before;
        int w3;
        w3 = -1;
        for (int x = WAYS - 1; x > w2; x--) if (mtag[s][x].valid) w3 = x;
        flip(w, s, 3);
        mtag[s][w].ce = 1;
        flip(w2, s, 1);
        flip(w2, s, 6);
        flip(w2, s, COPY_W + 2);
        flip(w2, s, COPY_W + 8);
        mtag[s][w2].ue = 1;
        if (w3 >= 0) begin
          flip(w3, s, 0);
          flip(w3, s, 4);
          flip(w3, s, COPY_W + 1);
          flip(w3, s, COPY_W + 7);
          mtag[s][w3].ue = 1;
        end
        events_before = got_err.size();
        directed(0, longint'(TAGS_USED + 4) * SETS + s);
        repeat (2) @(posedge clk);
        check(got_err.size() == events_before + 1, "a lookup with three bad ways raised more than one event");
        compare_errors("uncorrectable and correctable tag errors in one lookup");
        if (w3 >= 0) begin
          directed(0, longint'(TAGS_USED + 5) * SETS + s);
          compare_errors("second uncorrectable tag error of the set");
        end
        directed(0, longint'(TAGS_USED + 6) * SETS + s);
        compare_errors("correctable tag error left by the earlier lookups");
        drain();
        compare_tags("after errors in several ways");
      end
    end

    // Pipelined traffic with kills, data holds and fill errors
    $display("[%0d] phase 3: pipelined traffic", cycle);
    stop_issue = 0;
    single_mode = 0;
    kill_pct = 3;
    hold_pct = 5;
    state_err_pct = 1;
    fill_err_pct = 8;
    run_ops(3000);
    drain();
    compare_tags("after phase 3");
    state_err_pct = 0;
    repeat (10) @(posedge clk);
    compare_errors("phase 3");

    // Partition 1 owns no group, so its misses allocate nothing
    $display("[%0d] phase 4: no group for partition 1", cycle);
    drain();
    rg_gmask[GROUPS+:GROUPS] = '0;
    run_ops(1500);
    drain();
    rg_gmask = '1;
    compare_tags("after phase 4");

    // Failed lines, one op at a time
    $display("[%0d] phase 5: failed-line table", cycle);
    single_mode = 1;
    kill_pct = 0;
    hold_pct = 0;
    fill_err_pct = 0;
    stop_issue = 1;
    begin
      int s;
      int w;
      longint hit_line;
      longint miss_line;
      int resp_before;
      s = 2;
      w = find_valid(s, -1);
      hit_line = (w >= 0) ? mtag[s][w].tag * SETS + s : longint'(5) * SETS + s;
      miss_line = longint'(TAGS_USED + 5) * SETS + s;
      resp_before = n_flt_resp;
      flt_insert(hit_line);
      directed(0, hit_line);
      flt_insert(miss_line);
      directed(1, miss_line);
      check(n_flt_resp == resp_before + 2, "ops on failed lines were not answered SLVERR");
      directed_insert_at_t1(0, miss_line + SETS);
      check(n_flt_resp == resp_before + 3, "a line inserted while its op was at T1 was missed");
      directed(1, miss_line + 2 * SETS);
      check(n_flt_resp == resp_before + 3, "an op on a line outside the table was answered SLVERR");

      // Fill the table and drop two lines
      flt_insert(miss_line + 3 * SETS);
      flt_insert(miss_line + 4 * SETS);
      flt_insert(miss_line + 5 * SETS);
      check(n_flt_drop == 2, "lines dropped before the table was full");
      directed(0, miss_line + 6 * SETS);
      check(n_flt_resp == resp_before + 4, "a miss after overflow was not answered SLVERR");
      wait_idle();
      w = find_valid(s, (w >= 0) ? w : -1);
      if (w >= 0 && mtag[s][w].tag * SETS + s != hit_line) begin
        directed(0, mtag[s][w].tag * SETS + s);
        check(n_flt_resp == resp_before + 4, "a hit after overflow was answered SLVERR");
      end

      // Clear one entry and the flag, then insert again
      rg_flt_clear <= 4'b0001;
      rg_flt_ovf_clear <= 1'b1;
      @(posedge clk);
      rg_flt_clear <= 4'b0000;
      rg_flt_ovf_clear <= 1'b0;
      @(posedge clk);
      directed(0, hit_line);
      check(n_flt_resp == resp_before + 4, "a cleared line was still answered SLVERR");
      flt_insert(miss_line + 7 * SETS);
      rg_flt_clear <= 4'b1111;
      wb_fail_valid <= 1'b1;
      wb_fail_line <= miss_line + 8 * SETS;
      @(posedge clk);
      rg_flt_clear <= 4'b0000;
      wb_fail_valid <= 1'b0;
      repeat (2) @(posedge clk);
      check(flt_valid == 4'b0001, "an insert beside a clear of every entry");
      rg_flt_clear <= 4'b1111;
      @(posedge clk);
      rg_flt_clear <= 4'b0000;
      repeat (2) @(posedge clk);
      check(exp_flt_err.size() == 0, "FLT_OVF events missing");
    end
    drain();
    compare_tags("after phase 5");

    // System ops beside pipelined traffic
    $display("[%0d] phase 6: maintenance steps and retires under traffic", cycle);
    single_mode = 0;
    stop_issue = 0;
    hold_pct = 5;
    fill_err_pct = 4;
    sys_pct = 25;
    claim_pct = 20;
    room_pct = 10;
    run_ops(3000);
    sys_pct = 0;
    claim_pct = 0;
    room_pct = 0;
    rg_mt_wb_claim <= 1'b0;
    drain();
    compare_tags("after phase 6");
    $display("steps %0d: acted %0d write-back %0d more %0d wait %0d mask %0d; retires %0d: acted %0d write-back %0d retry %0d",
             n_step, n_step_acted, n_step_wback, n_step_more, n_step_wait, n_step_ms, n_rt,
             n_rt_acted, n_rt_wback, n_rt_retry);
    $display("cycles without retire room %0d", n_room_low);
    $display("front replays under a retire's claim %0d, writes held behind a write-back entry %0d",
             n_rt_claim_wait, n_wb_write_hold);
    check(n_step_acted > 20 && n_step_wback > 5 && n_step_more > 5 && n_step_wait > 0 &&
              n_step_ms > 0 && n_rt_acted > 20 && n_rt_wback > 5 && n_rt_retry > 0 &&
              n_rt_claim_wait > 0, "system ops did not reach every outcome");

    // A line that a clean wrote back stays in its way beside its write-back entry
    $display("[%0d] phase 7: a cleaned line beside its write-back entry", cycle);
    single_mode = 1;
    hold_pct = 0;
    fill_err_pct = 0;
    stop_issue = 1;
    begin
      int s;
      int w;
      longint line;
      int hits_before;
      int held_before;
      s = 5;
      line = longint'(TAGS_USED + 7) * SETS + s;
      directed(1, line);
      wait_idle();
      w = -1;
      for (int x = WAYS - 1; x >= 0; x--)
        if (mtag[s][x].valid && mtag[s][x].tag == line / SETS) w = x;
      if (w < 0 || !mtag[s][w].dirty) fail("the written line is not dirty in the array");
      else begin
        wb_slow = 1;
        step_offer = '{1, s, WAYS'(1) << w, 0, 0, 0};
        step_busy = 1;
        rg_mt_valid <= 1'b1;
        rg_mt_op <= 2'd1;
        rg_mt_set <= s[SET_W-1:0];
        rg_mt_ways <= WAYS'(1) << w;
        rg_mt_range <= 1'b0;
        rg_mt_lo <= '0;
        rg_mt_hi <= '0;
        while (step_busy) @(posedge clk);
        check(find_wbuf(line) >= 0 && mtag[s][w].valid && !mtag[s][w].dirty,
              "the clean did not leave the line clean beside its write-back entry");
        hits_before = n_hit;
        directed(0, line);
        check(n_hit == hits_before + 1, "a read of the cleaned line did not hit");
        held_before = n_wb_write_hold;
        wb_slow = 0;
        directed(1, line);
        check(n_wb_write_hold > held_before,
              "a write to the cleaned line did not wait for its write-back entry");
        check(n_hit == hits_before + 2, "the write did not hit once the entry freed");
      end
    end
    drain();
    compare_tags("after phase 7");

    // Compare event counts
    for (int p = 0; p < PARTS; p++)
      for (int k = 0; k < 4; k++)
        check(exp_evt[p][k] == got_evt[p][k], $sformatf(
              "partition %0d event %0d: %0d expected, %0d seen", p, k, exp_evt[p][k], got_evt[p][k]));

    $display("commits %0d: hit %0d merge %0d forward %0d alloc %0d noalloc %0d wthru %0d resp %0d kill %0d",
             n_commit, n_hit, n_merge, n_fwd, n_alloc, n_noalloc, n_wthru, n_resp, n_kill);
    $display("replays %0d (parked %0d), fills %0d (errors %0d), state errors %0d", n_replay, n_park,
             n_fill, n_fill_err, n_state_err);
    $display("commits within three cycles of a fill in their set %0d, allocating %0d", n_fill_race,
             n_fill_race_alloc);
    check(n_fill_race_alloc > 0, "no allocating miss met a fill that had just committed in its set");
    check(n_hit > 100 && n_merge > 20 && n_alloc > 100 && n_fwd > 0 && n_noalloc > 0 &&
              n_wthru > 0 && n_kill > 0 && n_replay > 0 && n_park > 0 && n_fill_err > 0 && n_state_err > 0,
          "traffic did not reach every outcome");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tagpipe failed");
    $finish;
  end

  // Watchdog
  initial begin
    #(MAX_CYCLES * 10);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog: %0d cycles", MAX_CYCLES);
  end

endmodule
