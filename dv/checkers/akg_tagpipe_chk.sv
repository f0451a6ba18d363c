// Tag pipeline checker
module akg_tagpipe_chk #(
    parameter WAYS   = 16,
    parameter WAY_W  = 4,
    parameter MSHR_W = 5,
    parameter DT_HOLD_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire fe_op_valid,
    input wire tp_op_ready,
    input wire tp_init_done,
    input wire ms_fill_valid,
    input wire [MSHR_W-1:0] ms_fill_idx,
    input wire tp_fill_grant,
    input wire tp_unpark,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire tp_cmt_valid,
    input wire tp_cmt_replay,
    input wire tp_cmt_park,
    input wire tp_ms_alloc_valid,
    input wire ms_free_valid,
    input wire tp_ms_merge_valid,
    input wire tp_wb_alloc_valid,
    input wire wb_free_valid,
    input wire tp_dop_valid,
    input wire tp_rp_upd_valid,
    input wire tp_rp_upd_alloc,
    input wire tp_evt_valid,
    input wire tp_tag_err_valid,
    input wire tp_state_err_valid,
    input wire tp_flt_err_valid,
    input wire t4_commit,
    input wire t4_front,
    input wire t4_kill,
    input wire t4_replay,
    input wire t4_fill_hazard,
    input wire t4_alloc,
    input wire t4_noalloc,
    input wire t4_replay_any,
    input wire t4_clear,
    input wire t4_need_mshr,
    input wire tag_err_raised,
    input wire state_err_raised,
    input wire flt_err_raised,
    input wire rg_mt_valid,
    input wire tp_mt_ready,
    input wire tp_mt_done_valid,
    input wire tp_mt_done_acted,
    input wire tp_mt_done_wback,
    input wire tp_mt_done_wait_wb,
    input wire [WAY_W-1:0] tp_mt_done_way,
    input wire dt_rt_valid,
    input wire tp_rt_ready,
    input wire tp_rt_done_valid,
    input wire tp_rt_done_retry,
    input wire tp_rt_done_wb,
    input wire dt_rt_room,
    input wire t4_hit,
    input wire sys_valid,
    input wire wb_claim,
    input wire t4_sys,
    input wire t3_front,
    input wire [WAYS-1:0] t3_match,
    input wire [WAYS-1:0] t3_rsv,
    input wire [WAYS-1:0] t3_rsv_seen,
    input wire t4_tag_write,
    input wire [WAYS-1:0] array_wr_en,
    input wire walk_busy,
    input wire dt_hold_req,
    input wire [DT_HOLD_W-1:0] dt_hold_reg,
    input wire [WAYS-1:0] step_qual,
    input wire [WAYS-1:0] step_pick,
    input wire step_pick_any,
    input wire [WAY_W-1:0] step_index,
    input wire [WAYS-1:0] step_t3_dirty,
    input wire step_needs_wb,
    input wire step_inval
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  reg hold_asked_reg;
  reg [2:0] sys_lost_reg;

  // Note the first bubble request after reset
  always @(posedge clk) begin
    if (!rst_n) hold_asked_reg <= 1'b0;
    else if (dt_hold_req) hold_asked_reg <= 1'b1;
  end

  // Keep D0 free five cycles after a bubble request
  a_hold_bubble :
  assert property (dt_hold_req |-> ##5 !tp_dop_valid);

  // No bubble is owed to the data array before it has asked for one
  a_no_unasked_bubble :
  assert property (!hold_asked_reg |-> dt_hold_reg == '0);

  // T0 arbitration
  a_ready_needs_valid :
  assert property (tp_op_ready |-> fe_op_valid && tp_init_done);
  a_grant_needs_request :
  assert property (tp_fill_grant |-> ms_fill_valid && !tp_op_ready && tp_init_done);
  a_step_needs_valid :
  assert property (tp_mt_ready |-> rg_mt_valid && tp_init_done && !tp_op_ready && !tp_fill_grant);
  a_retire_needs_valid :
  assert property (tp_rt_ready |-> dt_rt_valid && tp_init_done && !tp_op_ready && !tp_fill_grant);
  a_one_system_grant :
  assert property (!(tp_mt_ready && tp_rt_ready));
  a_unpark_at_grant :
  assert property (tp_unpark == tp_fill_grant);
  a_no_grant_on_tag_write :
  assert property (t4_tag_write |-> !tp_fill_grant && !tp_op_ready && !tp_mt_ready && !tp_rt_ready);
  a_no_grant_beside_system_op :
  assert property (t4_sys |-> t4_tag_write);
  a_no_op_before_init :
  assert property (!tp_init_done |-> !tp_op_ready && !tp_fill_grant && !tp_cmt_valid);

  // Tag RAM port use
  a_lookup_alone :
  assert property (tp_op_ready |-> array_wr_en == '0);
  a_walk_alone :
  assert property (walk_busy |-> !t4_tag_write && !tp_fill_grant);

  // Fill ops leave T4 four cycles after the grant
  a_fill_commit :
  assert property (tp_fill_grant |-> ##4 tp_fill_cmt_valid && tp_fill_cmt_idx == $past(
      ms_fill_idx, 4
  ));
  a_fill_commit_granted :
  assert property (tp_fill_cmt_valid |-> $past(tp_fill_grant, 4));
  a_one_op_at_t4 :
  assert property ($onehot0({tp_fill_cmt_valid, tp_cmt_valid, tp_mt_done_valid, tp_rt_done_valid}));

  // System ops report at T4 four cycles after their grant
  a_step_done :
  assert property (tp_mt_ready |-> ##4 tp_mt_done_valid);
  a_step_done_granted :
  assert property (tp_mt_done_valid |-> $past(tp_mt_ready, 4));
  a_retire_done :
  assert property (tp_rt_ready |-> ##4 tp_rt_done_valid);
  a_retire_done_granted :
  assert property (tp_rt_done_valid |-> $past(tp_rt_ready, 4));
  a_step_outcome :
  assert property (tp_mt_done_valid |-> !(tp_mt_done_acted && tp_mt_done_wait_wb));
  a_step_wback_acted :
  assert property (tp_mt_done_wback |-> tp_mt_done_acted && tp_wb_alloc_valid && tp_dop_valid);
  a_retire_retry_quiet :
  assert property (tp_rt_done_retry |-> !tp_wb_alloc_valid && !tp_dop_valid && array_wr_en == '0);
  a_retire_wb_evict :
  assert property (tp_rt_done_wb |-> tp_rt_done_valid && !tp_rt_done_retry && tp_wb_alloc_valid &&
      tp_dop_valid);

  // Check that hits and fills wait for room in the retire queue
  a_hit_needs_room :
  assert property (t4_commit && t4_hit |-> dt_rt_room);
  a_fill_needs_room :
  assert property (tp_fill_grant |-> dt_rt_room);

  // Count arbitrations a waiting system op lost to front ops
  always @(posedge clk) begin
    if (!rst_n) sys_lost_reg <= '0;
    else if (tp_mt_ready || tp_rt_ready) sys_lost_reg <= '0;
    else if (sys_valid && tp_op_ready) sys_lost_reg <= sys_lost_reg + 1'b1;
  end

  a_system_op_turn :
  assert property (sys_lost_reg <= 3'd3);

  // A system op waiting for a write-back entry keeps front ops off it
  a_claim_kept :
  assert property (wb_claim && tp_cmt_valid |-> !tp_wb_alloc_valid);
  a_retry_claims :
  assert property (tp_rt_done_retry |=> wb_claim);

  // A step that acted wrote the way it reports
  a_step_way :
  assert property (tp_mt_done_acted |-> array_wr_en == ({{(WAYS - 1) {1'b0}}, 1'b1} << tp_mt_done_way));

  // Commit reports and their side effects
  a_park_is_replay :
  assert property (tp_cmt_park |-> tp_cmt_replay);
  a_alloc_needs_free_mshr :
  assert property (tp_ms_alloc_valid |-> ms_free_valid && t4_commit);
  a_alloc_needs_free_wbuf :
  assert property (tp_wb_alloc_valid |-> wb_free_valid && (t4_commit || t4_sys));
  a_alloc_or_merge :
  assert property (!(tp_ms_alloc_valid && tp_ms_merge_valid));
  a_merge_on_commit :
  assert property (tp_ms_merge_valid |-> t4_commit);
  a_dop_on_commit :
  assert property (tp_dop_valid |-> t4_commit || tp_fill_cmt_valid || t4_sys);
  a_state_on_commit :
  assert property (tp_rp_upd_valid |-> t4_commit || tp_fill_cmt_valid);
  a_state_alloc_on_mshr :
  assert property (tp_rp_upd_alloc |-> tp_ms_alloc_valid);

  // Hold the T3 copies equal to the T4 terms they stand for
  a_clear_copy :
  assert property (t4_clear == (t4_front && !t4_kill && !t4_replay && !t4_fill_hazard));
  a_need_mshr_copy :
  assert property (t4_need_mshr == (t4_alloc || t4_noalloc));
  a_commit_or_replay :
  assert property (t4_commit == (t4_front && !t4_kill && !t4_replay_any));

  // A line matches at most one way, and never a reserved one
  a_one_way_matches :
  assert property (t3_front |-> $onehot0(t3_match));
  a_reserved_never_matches :
  assert property (t3_front |-> (t3_match & t3_rsv) == '0);

  // T4 tag writes leave reserved ways to their fills
  a_tag_write_not_reserved :
  assert property (t4_tag_write |-> (array_wr_en & $past(t3_rsv_seen)) == '0);

  // Every event leaves on its own source in the next cycle
  // An event raised in the cycle before a reset is dropped by that reset.
  a_counter_event :
  assert property ($past(rst_n) |-> tp_evt_valid == $past(t4_commit));
  a_tag_error_kept :
  assert property ($past(rst_n) |-> tp_tag_err_valid == $past(tag_err_raised));
  a_state_error_kept :
  assert property ($past(rst_n) |-> tp_state_err_valid == $past(state_err_raised));
  a_flt_error_kept :
  assert property ($past(rst_n) |-> tp_flt_err_valid == $past(flt_err_raised));

  // Outputs are known outside reset
  a_known :
  assert property (!$isunknown(
      {
        tp_op_ready,
        tp_fill_grant,
        tp_cmt_valid,
        tp_fill_cmt_valid,
        tp_dop_valid,
        tp_evt_valid,
        tp_tag_err_valid,
        tp_state_err_valid,
        tp_flt_err_valid,
        tp_mt_ready,
        tp_rt_ready,
        tp_mt_done_valid,
        tp_rt_done_valid
      }
  ));
  a_known_commit :
  assert property (tp_cmt_valid |-> !$isunknown(
      {tp_cmt_replay, tp_cmt_park, tp_ms_alloc_valid, tp_ms_merge_valid, tp_wb_alloc_valid}
  ));

  // Check the step's group summaries against its T4 pick
  logic [WAYS-1:0] step_dirty;

  always @(posedge clk) step_dirty <= step_t3_dirty;

  a_step_pick :
  assert property (step_pick == (step_qual & (~step_qual + 1'b1)) && step_pick_any == |step_qual &&
      step_needs_wb == (|(step_pick & step_dirty) && !step_inval) &&
      (step_pick_any ? step_pick[step_index] : step_index == '0));

endmodule
