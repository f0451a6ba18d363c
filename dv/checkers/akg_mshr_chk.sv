// MSHR checker
`include "akg_defs.vh"

module akg_mshr_chk #(
    parameter MSHRS  = 32,
    parameter MSHR_W = $clog2(MSHRS)
) (
    input wire              clk,
    input wire              rst_n,
    input wire              tp_t1_valid,
    input wire [ MSHRS-1:0] cam_hit,
    input wire [ MSHRS-1:0] valid_reg,
    input wire [ MSHRS-1:0] closed_reg,
    input wire [ MSHRS-1:0] fetch_reg,
    input wire              ms_free_valid,
    input wire [MSHR_W-1:0] ms_free_idx,
    input wire              tp_ms_alloc_valid,
    input wire [MSHR_W-1:0] tp_ms_alloc_idx,
    input wire              tp_ms_merge_valid,
    input wire [MSHR_W-1:0] tp_ms_merge_idx,
    input wire              ms_fill_valid,
    input wire [MSHR_W-1:0] ms_fill_idx,
    input wire              ms_fill_dirty,
    input wire [       1:0] ms_fill_resp,
    input wire              ms_fill_noalloc,
    input wire              fill_entry_dirty,
    input wire [       1:0] fill_entry_resp,
    input wire              fill_entry_noalloc,
    input wire              tp_fill_grant,
    input wire              tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire [MSHR_W-1:0] cmt_idx,
    input wire              ms_dt_fill_valid,
    input wire              ms_dt_fill_nofetch,
    input wire [       3:0] ms_dt_fill_tgt_write,
    input wire [       1:0] ms_dt_fill_resp,
    input wire              ms_fetch_valid,
    input wire [MSHR_W-1:0] ms_fetch_idx,
    input wire              wb_fetch_ready,
    input wire              wb_ms_r_valid,
    input wire [MSHR_W-1:0] wb_ms_r_idx,
    input wire              buffer_low_wr,
    input wire              buffer_high_wr,
    input wire [MSHR_W-1:0] buffer_wr_idx,
    input wire              fill_check,
    input wire [       7:0] fill_ue,
    input wire [       7:0] fill_ce,
    input wire              ms_err_valid,
    input wire [       3:0] ms_err_code
);

  // Allocate only the advertised free entry
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_alloc_valid |-> ms_free_valid && tp_ms_alloc_idx == ms_free_idx &&
      !valid_reg[tp_ms_alloc_idx]);

  a_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ms_free_valid |-> !valid_reg[ms_free_idx]);

  a_free_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ms_free_valid == !(&valid_reg));

  // Merge only into an open entry
  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_ms_merge_valid |-> valid_reg[tp_ms_merge_idx] && !closed_reg[tp_ms_merge_idx]);

  // Keep one T4 update per cycle
  a_t4_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {tp_ms_alloc_valid, tp_ms_merge_valid, tp_fill_cmt_valid}
  ));

  // Hold a fill request until granted
  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_fill_valid && !tp_fill_grant |=> ms_fill_valid && $stable(
      ms_fill_idx
  ));

  a_fill_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_fill_valid |-> valid_reg[ms_fill_idx] && !closed_reg[ms_fill_idx] &&
      !fetch_reg[ms_fill_idx]);

  // Offer the output entry's own flags and response
  a_fill_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_fill_valid |-> ms_fill_dirty == fill_entry_dirty && ms_fill_resp == fill_entry_resp &&
      ms_fill_noalloc == fill_entry_noalloc);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tp_fill_grant |-> ms_fill_valid);

  // Commit a granted entry and deliver its line two cycles later
  a_cmt_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_fill_cmt_valid |-> valid_reg[tp_fill_cmt_idx] && closed_reg[tp_fill_cmt_idx]);

  // The unit's own record of the committing entry agrees with the tag pipe's
  a_cmt_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      tp_fill_cmt_valid |-> tp_fill_cmt_idx == cmt_idx);

  a_dt_fill_after :
  assert property (@(posedge clk) disable iff (!rst_n) tp_fill_cmt_valid |-> ##2 ms_dt_fill_valid);

  a_dt_fill_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ms_dt_fill_valid |-> $past(
      tp_fill_cmt_valid, 2
  ));

  // Hold a fetch until accepted
  a_fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_fetch_valid && !wb_fetch_ready |=> ms_fetch_valid && $stable(
      ms_fetch_idx
  ));

  a_fetch_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_fetch_valid |-> valid_reg[ms_fetch_idx] && fetch_reg[ms_fetch_idx]);

  // Take beats only for a fetching entry
  a_beat_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_ms_r_valid |-> valid_reg[wb_ms_r_idx] && fetch_reg[wb_ms_r_idx]);

  // Keep one entry per line
  a_line_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tp_t1_valid |-> $onehot0(cam_hit));

  // Keep valids low through reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 1'b1 |-> !ms_fill_valid && !ms_fetch_valid && !ms_dt_fill_valid && !ms_free_valid);

  c_merge_on_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      tp_fill_grant && tp_ms_merge_valid && tp_ms_merge_idx == ms_fill_idx);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) !ms_free_valid);

  // Never read a line buffer row in the cycle it is written
  a_buffer_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tp_fill_cmt_valid && (buffer_low_wr || buffer_high_wr) && tp_fill_cmt_idx == buffer_wr_idx));

  // Report every fill read with an error, uncorrectable first
  a_fill_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_check && (|{fill_ue, fill_ce}) |=> ms_err_valid &&
      ms_err_code == ((|$past(fill_ue)) ? 4'd14 : 4'd15));

  a_fill_event_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_err_valid |-> $past(fill_check && (|{fill_ue, fill_ce})));

  // Check fills allocated without a fetch
  // The first target wrote the whole line, and no line buffer word is checked for them.
  a_nofetch_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      ms_dt_fill_valid && ms_dt_fill_nofetch |->
      ms_dt_fill_tgt_write[0] && ms_dt_fill_resp == 2'b00 && fill_ue == 8'h00);

endmodule
