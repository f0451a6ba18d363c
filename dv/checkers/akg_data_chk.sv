// Data array checker
`include "akg_defs.vh"

module akg_data_chk #(
    parameter ROW_W = 15,
    parameter SET_W = 11,
    parameter WAY_W = 4,
    parameter TAG_W = 23,
    parameter RT_DEPTH = 16,
    parameter WQ_W = 4,
    parameter WQ_DEPTH = 16,
    parameter FILL_W = 2,
    parameter FILL_DEPTH = 4,
    parameter LAND_BOUND = 7
) (
    input wire clk,
    input wire rst_n,
    input wire tp_dop_valid,
    input wire [`AKG_DOP_W-1:0] tp_dop_kind,
    input wire [1:0] tp_dop_resp,
    input wire ms_dt_fill_valid,
    input wire [1:0] ms_dt_fill_resp,
    input wire dt_init_done,
    input wire wb_dt_cmp_valid,
    input wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input wire [1:0] wb_dt_cmp_resp,
    input wire dt_wb_cmp_ready,
    input wire dt_ret_valid,
    input wire dt_hold_req,
    input wire [1:0] bank_en,
    input wire [1:0] bank_we,
    input wire wq_push_valid,
    input wire wq_push_rewrite,
    input wire [WQ_W-1:0] wq_tail_idx,
    input wire [WQ_W:0] wq_count,
    input wire land_go,
    input wire wq_head_ready,
    input wire [WQ_W-1:0] wq_head_idx,
    input wire [ROW_W-1:0] wq_head_row,
    input wire fill_cap,
    input wire [FILL_W:0] fill_count,
    input wire scrub_go,
    input wire reissue,
    input wire [1:0] d0_banks,
    input wire [1:0] read_banks,
    input wire ue_any,
    input wire ce_any,
    input wire dt_err_valid,
    input wire dt_rt_valid,
    input wire [SET_W-1:0] dt_rt_set,
    input wire [WAY_W-1:0] dt_rt_way,
    input wire [TAG_W-1:0] dt_rt_tag,
    input wire dt_rt_any,
    input wire tp_rt_ready,
    input wire tp_rt_done_valid,
    input wire tp_rt_done_retry,
    input wire dt_rt_clean,
    input wire rt_head_flag,
    input wire rt_head_written,
    input wire [ROW_W+TAG_W+3:0] rt_head_copy,
    input wire [ROW_W+TAG_W+3:0] rt_head_entry,
    input wire rt_head_merge,
    input wire evict_d0,
    input wire [ROW_W-1:0] evict_d0_row,
    input wire [TAG_W-1:0] evict_d0_tag,
    input wire evict_dropped,
    input wire rt_push,
    input wire rt_pop,
    input wire [$clog2(RT_DEPTH):0] rt_count,
    input wire [RT_DEPTH-1:0] rt_entry_valid,
    input wire rt_inflight,
    input wire evict_reissue_late,
    input wire fill_raise,
    input wire fill_merge,
    input wire fill_part_fail,
    input wire [63:0] fill_strobes,
    input wire [7:0] fill_bad
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Check initialization
  a_no_op_before_init :
  assert property (tp_dop_valid |-> dt_init_done);
  a_init_done_stays :
  assert property (dt_init_done |=> dt_init_done);

  // Check fill descriptor timing
  a_fill_desc_timing :
  assert property (ms_dt_fill_valid == $past(tp_dop_valid && (tp_dop_kind == `AKG_DOP_FILL), 2));
  a_fill_desc_resp :
  assert property (ms_dt_fill_valid |-> ms_dt_fill_resp == $past(tp_dop_resp, 2));

  // Check the completion handshake
  a_cmp_ready_with_valid :
  assert property (dt_wb_cmp_ready |-> wb_dt_cmp_valid);
  a_cmp_held :
  assert property (wb_dt_cmp_valid && !dt_wb_cmp_ready |=> wb_dt_cmp_valid && $stable(
      wb_dt_cmp_slot
  ) && $stable(
      wb_dt_cmp_resp
  ));

  // Check queue overflow
  a_wq_no_overflow :
  assert property (wq_push_valid |-> wq_count < WQ_DEPTH);
  a_fill_no_overflow :
  assert property (fill_cap |-> fill_count < FILL_DEPTH);

  // Check bank write enables
  a_bank_we_en :
  assert property ((bank_we & ~bank_en) == 2'b00);

  // Check scrub read cycles
  a_scrub_free_cycle :
  assert property (scrub_go |-> !tp_dop_valid && !reissue && !wq_head_ready && (d0_banks == 2'b00));
  a_scrub_no_land :
  assert property (scrub_go |-> !land_go);

  // Check one event per failed read
  a_err_per_read :
  assert property (dt_err_valid == $past((read_banks != 2'b00) && (ue_any || ce_any)));

  // Check the retire handshake
  a_rt_held :
  assert property (dt_rt_valid && !tp_rt_ready |=> dt_rt_valid && $stable(
      {dt_rt_set, dt_rt_way, dt_rt_tag, dt_rt_any}
  ));
  a_rt_ready_with_valid :
  assert property (tp_rt_ready |-> dt_rt_valid);
  a_rt_one_in_flight :
  assert property (tp_rt_ready |=> !dt_rt_valid throughout tp_rt_done_valid [-> 1]);
  a_rt_done_in_flight :
  assert property (tp_rt_done_valid |-> rt_inflight);

  // Check that only an applied write or a fill clears the flag of the head retire
  a_rt_flag_applied :
  assert property (rt_head_flag && !rt_pop && !rt_head_written |=> rt_head_flag);

  // Check the head copy against the head entry
  // Case equality lets an entry that was never written match its copy.
  a_rt_head_copy :
  assert property (rt_head_copy === rt_head_entry);

  // Check that no raise merges into the head
  a_rt_no_head_merge :
  assert property (!rt_head_merge);

  // Check that an eviction committed just before a clean retire's T4 is dropped
  a_evict_before_retire :
  assert property (tp_rt_done_valid && !tp_rt_done_retry && dt_rt_clean && $past(evict_d0) &&
      ({dt_rt_set, dt_rt_way, dt_rt_tag} == $past({evict_d0_row, evict_d0_tag})) |=> evict_dropped);

  // Check that a reissued eviction finds its fill's retire decision
  // A decision still waiting must be settled by the fill's raise in the reissue's D2 cycle.
  a_late_drop_settled :
  assert property (evict_reissue_late |-> fill_raise);

  // Check retire queue overflow
  a_rt_no_overflow :
  assert property (rt_push |-> (rt_count < RT_DEPTH) || rt_pop);
  a_rt_pop_nonempty :
  assert property (rt_pop |-> rt_count != 0);
  c_rt_queue_half :
  cover property (rt_count >= RT_DEPTH / 2);

  // Check the retire count against the valid entries
  a_rt_count_valid :
  assert property (rt_count == $countones(rt_entry_valid));

  // Check outputs known out of reset
  a_known :
  assert property (!$isunknown(
      {dt_ret_valid, dt_hold_req, dt_init_done, dt_err_valid, dt_rt_valid}
  ));

  // Bound the pending write wait
  int unsigned wait_cycles;

  always @(posedge clk) begin
    if (!rst_n || !wq_head_ready || land_go) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  a_land_bound :
  assert property (wait_cycles < LAND_BOUND);

  // Check the early part-word decision of a fill merge
  function automatic bit part_word(input logic [63:0] strobes, input logic [7:0] bad);
    part_word = 1'b0;
    for (int w = 0; w < 8; w++)
    if (bad[w] && (|strobes[w*8+:8]) && !(&strobes[w*8+:8])) part_word = 1'b1;
  endfunction

  a_fill_part_fail :
  assert property (fill_merge |-> fill_part_fail == part_word(fill_strobes, fill_bad));

  // Check row write order
  longint unsigned cycle;
  longint unsigned entry_seq[WQ_DEPTH];
  longint unsigned last_land[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      last_land.delete();
    end else begin
      cycle <= cycle + 1;
      if (wq_push_valid) entry_seq[wq_tail_idx] <= wq_push_rewrite ? cycle - 3 : cycle;
      if (land_go) begin
        if (last_land.exists(int'(wq_head_row)))
          a_land_order :
          assert (entry_seq[wq_head_idx] > last_land[int'(wq_head_row)])
          else $error("row %0d written out of commit order", wq_head_row);
        last_land[int'(wq_head_row)] = entry_seq[wq_head_idx];
      end
    end
  end

endmodule
