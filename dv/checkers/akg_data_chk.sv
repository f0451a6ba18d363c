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
    parameter LAND_BOUND = 7,
    parameter REISSUE_BOUND = 7,
    parameter OWED_BOUND = 29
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
    input wire wq_head_valid,
    input wire wq_head_defer,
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
    input wire tp_rt_done_wb,
    input wire [ROW_W+TAG_W+10:0] rt_head_copy,
    input wire [ROW_W+TAG_W+10:0] rt_head_entry,
    input wire rt_head_merge,
    input wire [7:0] rt_head_applied,
    input wire rt_head_overwrite,
    input wire rt_head_filled,
    input wire rt_head_place,
    input wire rt_waiting,
    input wire evict_d0,
    input wire [ROW_W-1:0] evict_d0_row,
    input wire [TAG_W-1:0] evict_d0_tag,
    input wire d2_evict,
    input wire d2_reissue,
    input wire fill_d0,
    input wire [ROW_W-1:0] d2_row,
    input wire [TAG_W-1:0] d2_tag,
    input wire [7:0] evict_words,
    input wire fail_valid,
    input wire fail_known,
    input wire [ROW_W-1:0] fail_row,
    input wire [TAG_W-1:0] fail_tag,
    input wire [7:0] fail_words,
    input wire apply_valid,
    input wire [ROW_W-1:0] apply_row,
    input wire [TAG_W-1:0] apply_tag,
    input wire [7:0] apply_words,
    input wire dt_wb_valid,
    input wire dt_wb_drop,
    input wire [7:0] dt_wb_words,
    input wire [5:0] rt_owed,
    input wire [5:0] rt_owed_next,
    input wire rt_room,
    input wire scrub_room,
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
    input wire [7:0] fill_bad,
    input wire fill_ret_req,
    input wire fill_ret_due,
    input wire write_clean_fail,
    input wire [7:0] fail_raw_words,
    input wire fill_pop,
    input wire fill_landed,
    input wire [7:0] fill_kept_bad,
    input wire [3:0] fill_writes,
    input wire [3:0] fill_refused,
    input wire evict_defer,
    input wire [WQ_W-1:0] apply_idx,
    input wire [WQ_W-1:0] d2_land_idx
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
  // A fill op in either of the two cycles before a reset sends no descriptor.
  a_fill_desc_timing :
  assert property ($past(rst_n) && $past(rst_n, 2) |->
      ms_dt_fill_valid == $past(tp_dop_valid && (tp_dop_kind == `AKG_DOP_FILL), 2));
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
  assert property ($past(rst_n) |-> dt_err_valid == $past((read_banks != 2'b00) && (ue_any || ce_any)));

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

  // Check the head's word mask
  // Only a landing write adds words, a fill of the row sets every word, and only a raise that
  // knows the line's state replaces the mask. A head that waits for its eviction ignores fills.
  wire [7:0] head_words = rt_head_copy[ROW_W+TAG_W+:8];

  a_rt_words_applied :
  assert property (rt_head_copy[ROW_W+TAG_W+10] && !rt_pop && !rt_head_overwrite &&
      !rt_head_filled && !rt_head_place |=> head_words == $past(head_words | rt_head_applied));

  a_rt_wait_no_fill :
  assert property (rt_waiting && !rt_pop && !rt_head_overwrite |=>
      head_words == $past(head_words | rt_head_applied));

  // Check the head copy against the head entry
  // Case equality lets an entry that was never written match its copy.
  a_rt_head_copy :
  assert property (rt_head_copy === rt_head_entry);

  // Check that no raise merges into the head
  a_rt_no_head_merge :
  assert property (!rt_head_merge);

  // Check that an eviction committed just before the T4 of a retire that wrote nothing back finds
  // the retire's mask
  a_evict_before_retire :
  assert property (tp_rt_done_valid && !tp_rt_done_retry && !tp_rt_done_wb && rt_head_copy[ROW_W+TAG_W+10] &&
      !rt_head_copy[ROW_W+TAG_W+9] && $past(evict_d0) &&
      ({dt_rt_set, dt_rt_way, dt_rt_tag} == $past({evict_d0_row, evict_d0_tag})) |=>
      d2_evict && ((evict_words & ~$past(head_words | rt_head_applied)) == 8'h00));

  // Check that a retire that writes back holds the head until its eviction reaches D2
  a_rt_wait_evict :
  assert property (tp_rt_done_valid && !tp_rt_done_retry && tp_rt_done_wb |=> ##1 rt_pop);

  // Check the write-back mask
  a_wb_words_nonzero :
  assert property (dt_wb_valid && !dt_wb_drop |-> dt_wb_words != 8'h00);

  // Check dropped and strobed evictions against the writes that landed
  // A shadow per line is seeded by every raise that knows the line's state and collects the words
  // of the writes to that line that land after it, whatever line the way holds by then. Only strobed evictions are checked against it,
  // because a full eviction may follow a read's raise that knows nothing. A fill of the row
  // clears the row's shadows at its D2, because the writes to the new line are younger than
  // every eviction of the old one. A reissued eviction of the old line is then left unchecked.
  bit [7:0] shadow[int][longint];
  bit [7:0] shadow_now;
  bit shadow_hit;

  always_comb begin
    shadow_hit = 1'b0;
    shadow_now = 8'h00;
    if (fail_valid && fail_known && (fail_row == d2_row) && (fail_tag == d2_tag)) begin
      shadow_hit = 1'b1;
      shadow_now = fail_words;
    end else if (shadow.exists(int'(d2_row)) && shadow[int'(d2_row)].exists(longint'(d2_tag))) begin
      shadow_hit = 1'b1;
      shadow_now = shadow[int'(d2_row)][longint'(d2_tag)];
    end
    if (apply_valid && (apply_row == d2_row) && (apply_tag == d2_tag))
      shadow_now = shadow_now | apply_words;
  end

  // Follow deferred evictions
  // A deferred eviction takes its shadow in the cycle it would have reached D2. Until it reissues,
  // every write to its line that lands may add words, but only the writes committed before it
  // must, because younger writes land in the array after it has read the row.
  longint unsigned cycle;
  longint unsigned entry_seq[WQ_DEPTH];
  bit defer_live[WQ_DEPTH];
  bit defer_hit[WQ_DEPTH];
  int defer_row_of[WQ_DEPTH];
  longint defer_tag_of[WQ_DEPTH];
  longint unsigned defer_seq[WQ_DEPTH];
  bit [7:0] defer_upper[WQ_DEPTH];
  bit [7:0] defer_lower[WQ_DEPTH];
  int snap_slot[longint unsigned];
  bit [7:0] upper_now;
  bit [7:0] lower_now;
  bit defer_now;

  function automatic bit shadow_find(input int row, input longint tag, output bit [7:0] words);
    words = 8'h00;
    if (fail_valid && fail_known && (int'(fail_row) == row) && (longint'(fail_tag) == tag)) begin
      words = fail_words;
      return 1'b1;
    end
    if (shadow.exists(row) && shadow[row].exists(tag)) begin
      words = shadow[row][tag];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    defer_now = d2_evict && d2_reissue && defer_live[d2_land_idx];
    upper_now = defer_upper[d2_land_idx];
    lower_now = defer_lower[d2_land_idx];
    if (apply_valid && (int'(apply_row) == defer_row_of[d2_land_idx]) &&
        (longint'(apply_tag) == defer_tag_of[d2_land_idx])) begin
      upper_now = upper_now | apply_words;
      if (entry_seq[apply_idx] < defer_seq[d2_land_idx]) lower_now = lower_now | apply_words;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      snap_slot.delete();
      foreach (defer_live[i]) defer_live[i] = 1'b0;
    end else begin
      if (d2_evict && (evict_words != 8'hff)) begin
        a_wb_words_applied :
        assert (defer_now ? (!defer_hit[d2_land_idx] || ((evict_words & ~upper_now) == 8'h00)) :
                ((d2_reissue && !shadow_hit) ||
                 (shadow_hit && ((evict_words & ~shadow_now) == 8'h00))))
        else $error("row %0d evicted with words %h, applied %h", d2_row, evict_words,
                    defer_now ? upper_now : shadow_now);
      end
      if (d2_evict && (evict_words == 8'h00)) begin
        a_rt_drop_unless_applied :
        assert ((defer_now ? lower_now : shadow_now) == 8'h00)
        else $error("row %0d dropped after writes to words %h", d2_row,
                    defer_now ? lower_now : shadow_now);
      end

      // Take and grow the shadows of deferred evictions
      if (d2_evict && d2_reissue) defer_live[d2_land_idx] = 1'b0;
      foreach (defer_live[k])
      if (defer_live[k]) begin
        if (!defer_hit[k] && fail_valid && fail_known && (int'(fail_row) == defer_row_of[k]) &&
            (longint'(fail_tag) == defer_tag_of[k])) begin
          defer_hit[k] = 1'b1;
          defer_upper[k] = fail_words;
          defer_lower[k] = fail_words;
        end
        if (apply_valid && (int'(apply_row) == defer_row_of[k]) &&
            (longint'(apply_tag) == defer_tag_of[k])) begin
          defer_upper[k] |= apply_words;
          if (entry_seq[apply_idx] < defer_seq[k]) defer_lower[k] |= apply_words;
        end
      end
      if (snap_slot.exists(cycle)) begin
        int k;
        bit [7:0] found;
        k = snap_slot[cycle];
        defer_hit[k] = shadow_find(defer_row_of[k], defer_tag_of[k], found);
        if (apply_valid && (int'(apply_row) == defer_row_of[k]) &&
            (longint'(apply_tag) == defer_tag_of[k]))
          found = found | apply_words;
        defer_upper[k] = found;
        defer_lower[k] = found;
        defer_live[k] = 1'b1;
        snap_slot.delete(cycle);
      end
      if (evict_defer) begin
        defer_live[wq_tail_idx] = 1'b0;
        defer_row_of[wq_tail_idx] = int'(evict_d0_row);
        defer_tag_of[wq_tail_idx] = longint'(evict_d0_tag);
        defer_seq[wq_tail_idx] = cycle;
        snap_slot[cycle + 2] = int'(wq_tail_idx);
      end
      if (apply_valid && shadow.exists(int'(apply_row)) &&
          shadow[int'(apply_row)].exists(longint'(apply_tag)))
        shadow[int'(apply_row)][longint'(apply_tag)] |= apply_words;
      if ($past(fill_d0, 2)) shadow.delete(int'($past(evict_d0_row, 2)));
      if (fail_valid && fail_known) shadow[int'(fail_row)][longint'(fail_tag)] = fail_words;
    end
  end

  // Check the retire credit
  // Every op that may raise holds a credit, so the credit is never negative and stays within the
  // ops that can be in flight at once.
  a_rt_owed_bound :
  assert property (rt_owed <= OWED_BOUND && !(rt_owed == 6'd0 && rt_owed_next == 6'h3f));
  a_rt_room_owed :
  assert property (rt_room |-> rt_count + rt_owed <= RT_DEPTH);

  // Check that a scrub read leaves the room flag set
  a_scrub_room :
  assert property (scrub_go |-> scrub_room);
  a_scrub_room_inside :
  assert property (scrub_room |-> rt_room);
  a_scrub_keeps_room :
  assert property (scrub_room |-> rt_count + rt_owed + 9 <= RT_DEPTH);

  // Check the raise of a refused write of a clean line
  // The tag pipe has marked the line dirty, so the retire must say that memory holds every word.
  a_rt_refused_clean :
  assert property (write_clean_fail |-> fail_valid && fail_known && (fail_raw_words == 8'h00));

  // Check that a landed fill raises before it leaves when its line kept a bad word or when every
  // write it held was refused
  bit fill_raised;

  always @(posedge clk) begin
    if (!rst_n || fill_pop) fill_raised <= 1'b0;
    else if (fill_raise) fill_raised <= 1'b1;
  end

  a_fill_retire_raised :
  assert property (fill_pop && fill_landed && ((fill_kept_bad != 8'h00) ||
      ((fill_writes != 4'b0000) && ((fill_writes & ~fill_refused) == 4'b0000))) |->
      fill_raised || fill_raise);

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

  // Bound the deferred head's wait for a free D0 cycle
  int unsigned defer_cycles;

  always @(posedge clk) begin
    if (!rst_n || !(wq_head_valid && wq_head_defer) || reissue) defer_cycles <= 0;
    else defer_cycles <= defer_cycles + 1;
  end

  a_reissue_bound :
  assert property (defer_cycles < REISSUE_BOUND);

  // Check the early part-word decision of a fill merge
  function automatic bit part_word(input logic [63:0] strobes, input logic [7:0] bad);
    part_word = 1'b0;
    for (int w = 0; w < 8; w++)
    if (bad[w] && (|strobes[w*8+:8]) && !(&strobes[w*8+:8])) part_word = 1'b1;
  endfunction

  a_fill_part_fail :
  assert property (fill_merge |-> fill_part_fail == part_word(fill_strobes, fill_bad));

  // Check the registered return request of the fill head
  a_fill_ret_req :
  assert property (fill_ret_req == fill_ret_due);

  // Check row write order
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
