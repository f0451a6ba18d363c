// Slice feature cover points
`include "akg_defs.vh"

module akg_cover_chk #(
    parameter WAYS = 16,
    parameter MSHRS = 32,
    parameter PARTS = 4,
    parameter WAY_W = $clog2(WAYS),
    parameter GROUPS = WAYS / 4,
    parameter COUNTERS = PARTS * 4,
    parameter ERR_WORDS = (1 << `AKG_ERR_W) / 2
) (
    input wire clk,
    input wire rst_n,
    input wire copy_rst_n,

    input wire rp_t3_t4_hit,
    input wire [GROUPS-1:0] rp_moved_group,
    input wire tp_rp_upd_valid,
    input wire tp_rp_upd_promote,
    input wire [WAY_W-1:0] tp_rp_upd_way,
    input wire rp_t3_victim_valid,
    input wire [WAY_W-1:0] rp_t3_victim_way,
    input wire [GROUPS-1:0] tp_rp_t3_group_mask,
    input wire t3_alloc,
    input wire t3_noalloc,
    input wire t3_wthru,

    input wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire [MSHRS-1:0] ms_valid,

    input wire fe_op_valid,
    input wire tp_op_ready,
    input wire fe_op_write,
    input wire fe_op_stash,
    input wire [`AKG_PART_W-1:0] fe_op_alloc_part,
    input wire [`AKG_LINE_W-1:0] fe_op_line,
    input wire rg_mt_valid,
    input wire tp_mt_ready,
    input wire [1:0] rg_mt_op,
    input wire rg_mt_range,
    input wire [`AKG_LINE_W-1:0] rg_mt_lo,
    input wire [`AKG_LINE_W-1:0] rg_mt_hi,
    input wire [1:0] mt_scope,

    input wire evict_ue,
    input wire retire_full,
    input wire scrub_stale,
    input wire [3:0] tp_flt_valid,
    input wire flt_drop,
    input wire tp_state_err_valid,

    input wire errlog_overflow,
    input wire [ERR_WORDS*32-1:0] err_counts,
    input wire [COUNTERS*32-1:0] counts,
    input wire [COUNTERS-1:0] count_clear
);

  localparam [1:0] OP_CLEAN = 2'd1;
  localparam [1:0] SCOPE_RANGE = 2'd0;
  localparam [1:0] SCOPE_SETWAY = 2'd1;
  localparam [1:0] SCOPE_PART = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1);

  // Decode the events
  wire op_enter = fe_op_valid && tp_op_ready;
  wire bottom_hit_race = rp_t3_t4_hit && tp_rp_upd_valid && tp_rp_upd_promote && (|rp_moved_group) &&
      t3_alloc && rp_t3_victim_valid && tp_rp_upd_way[WAY_W-1:2] == rp_t3_victim_way[WAY_W-1:2];
  wire unplaced = t3_noalloc || t3_wthru;
  wire step_meets_front = tp_mt_ready && fe_op_valid;
  wire write_in_range = fe_op_valid && fe_op_write && fe_op_line >= rg_mt_lo && fe_op_line <= rg_mt_hi;
  reg [COUNTERS*32-1:0] counts_last;
  reg [COUNTERS-1:0] clear_last;
  reg count_wrap;
  reg err_count_full;

  // Find a counter that wrapped or an error count that saturated
  // A counter that falls without a clear in the cycle before has wrapped.
  always_ff @(posedge clk) begin
    counts_last <= counts;
    clear_last  <= count_clear;
  end

  always_comb begin
    count_wrap = 1'b0;
    for (int i = 0; i < COUNTERS; i++)
      if (!clear_last[i] && counts_last[32*i+:32] > counts[32*i+:32]) count_wrap = 1'b1;
    err_count_full = 1'b0;
    for (int i = 0; i < 2 * ERR_WORDS; i++) if (err_counts[16*i+:16] == 16'hffff) err_count_full = 1'b1;
  end

  // Cover the corner cases of the requirements
  c_hit_bottom_fill :
  cover property (bottom_hit_race);
  c_bottoms_awaiting_fill :
  cover property (unplaced && tp_rp_t3_group_mask != '0);
  c_mask_change_inflight :
  cover property (disable iff (copy_rst_n !== 1'b1)
      $past(copy_rst_n) && rg_gmask != $past(rg_gmask) && ms_valid != '0);
  c_dirty_victim_double :
  cover property (evict_ue);
  c_range_inval_writes :
  cover property (disable iff (copy_rst_n !== 1'b1)
      rg_mt_valid && rg_mt_range && rg_mt_op != OP_CLEAN && write_in_range);

  // Cover the error paths
  c_retire_queue_full :
  cover property (retire_full);
  c_flt_full :
  cover property (&tp_flt_valid);
  c_flt_overflow :
  cover property (flt_drop);
  c_errlog_overflow :
  cover property (disable iff (copy_rst_n !== 1'b1)
      $past(copy_rst_n) && errlog_overflow && !$past(errlog_overflow));
  c_scrub_meets_write :
  cover property (scrub_stale);
  c_state_reset :
  cover property (tp_state_err_valid);

  // Cover the software paths
  c_maint_range_traffic :
  cover property (disable iff (copy_rst_n !== 1'b1) step_meets_front && mt_scope == SCOPE_RANGE);
  c_maint_setway_traffic :
  cover property (disable iff (copy_rst_n !== 1'b1) step_meets_front && mt_scope == SCOPE_SETWAY);
  c_maint_part_traffic :
  cover property (disable iff (copy_rst_n !== 1'b1) step_meets_front && mt_scope == SCOPE_PART);
  c_count_wrap :
  cover property (disable iff (copy_rst_n !== 1'b1) $past(copy_rst_n) && count_wrap);
  c_errcount_saturate :
  cover property (disable iff (copy_rst_n !== 1'b1) err_count_full);
  c_no_group :
  cover property (unplaced && tp_rp_t3_group_mask == '0);
  c_stash_part0 :
  cover property (op_enter && fe_op_stash && fe_op_write && fe_op_alloc_part == 0);
  c_stash_part1 :
  cover property (op_enter && fe_op_stash && fe_op_write && fe_op_alloc_part == 1);

  // Cover the partitions that only the large build has
  generate
    if (PARTS > 2) begin : g_upper_parts
      c_stash_part2 :
      cover property (op_enter && fe_op_stash && fe_op_write && fe_op_alloc_part == 2);
      c_stash_part3 :
      cover property (op_enter && fe_op_stash && fe_op_write && fe_op_alloc_part == 3);
    end
  endgenerate

endmodule
