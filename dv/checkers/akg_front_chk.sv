// Front end assertions
`include "akg_defs.vh"

module akg_front_chk (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic [`AKG_SID_W-1:0] s_axi_rid,
    input logic [`AKG_BEAT_W-1:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic [`AKG_SID_W-1:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic fe_op_valid,
    input logic [`AKG_QID_W-1:0] fe_op_qid,
    input logic fe_op_write,
    input logic [`AKG_LINE_W-1:0] fe_op_line,
    input logic [`AKG_SLOT_W-1:0] fe_op_slot,
    input logic [1:0] fe_op_half,
    input logic tp_op_ready,
    input logic tp_cmt_valid,
    input logic [`AKG_QID_W-1:0] tp_cmt_qid,
    input logic tp_cmt_replay,
    input logic dt_ret_valid,
    input logic dt_ret_write,
    input logic [`AKG_SLOT_W-1:0] dt_ret_slot,
    input logic fe_err_valid,
    input logic [`AKG_ERR_W-1:0] fe_err_code,
    input logic [`AKG_QID_W:0] iq_head,
    input logic [`AKG_QID_W:0] iq_issue,
    input logic [`AKG_QID_W:0] iq_tail,
    input logic iq_pending,
    input logic iq_full,
    input logic iq_room,
    input logic [10:0] iq_index,
    input logic [`AKG_LINE_W-1:0] iq_issue_line,
    input logic [`AKG_SLOTS-1:0] rdb_valid,
    input logic [`AKG_SLOTS-1:0] rdb_ready,
    input logic [`AKG_SLOTS-1:0] rdb_head,
    input logic [`AKG_SLOTS-1:0] rdb_eligible,
    input logic rdb_ram_pick,
    input logic [`AKG_SLOTS-1:0] rdb_follow,
    input logic rdb_pick_has_succ,
    input logic [`AKG_SLOT_W-1:0] rdb_pick_succ,
    input logic rdb_pick_linking,
    input logic rdb_buffer_picked,
    input logic rdb_picked_has_succ,
    input logic [`AKG_SLOT_W-1:0] rdb_picked_succ,
    input logic [6:0] rdb_free_count,
    input logic [6:0] wdb_free_count,
    input logic w_order_avail,
    input logic [4:0] w_order_trk,
    input logic [4:0] w_order_lookup,
    input logic w_stg_any,
    input logic rdb_ram2_valid,
    input logic rdb_ram2_desc_valid,
    input logic rdb_ram2_data_valid,
    input logic w_stg_empty,
    input logic w_stg_one,
    input logic [6:0] w_stg_count,
    input logic [4:0] w_stg_head,
    input logic [4:0] w_stg_lookup,
    input logic [2:0] lq_count,
    input logic lq_empty,
    input logic rdb_rd_en,
    input logic [`AKG_SLOT_W-1:0] rdb_rd_addr,
    input logic rdb_wr_en,
    input logic [`AKG_SLOT_W-1:0] rdb_wr_addr,
    input logic rdb_kill_en,
    input logic [`AKG_SLOT_W-1:0] rdb_kill_addr,
    input logic rdb_check,
    input logic rdb_ue,
    input logic rdb_ce,
    input logic fe_rdb_err_valid,
    input logic [`AKG_ERR_W-1:0] fe_rdb_err_code,
    input logic wdb_rd_en,
    input logic [`AKG_SLOT_W-1:0] wdb_rd_addr,
    input logic wdb_wr_en,
    input logic [`AKG_SLOT_W-1:0] wdb_wr_addr,
    input logic wdb_check,
    input logic wdb_ue,
    input logic wdb_ce,
    input logic fe_wdb_err_valid,
    input logic [`AKG_ERR_W-1:0] fe_wdb_err_code
);

  localparam int QDEPTH = `AKG_QDEPTH;
  localparam logic [`AKG_ERR_W-1:0] ERR_RDB_UE = 4'd11;
  localparam logic [`AKG_ERR_W-1:0] ERR_WDB_UE = 4'd12;
  localparam logic [`AKG_ERR_W-1:0] ERR_BUF_CE = 4'd15;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Count open bursts at the ports
  int reads_open;
  int writes_open;
  int w_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
      writes_open <= 0;
      w_open <= 0;
    end else begin
      reads_open <= reads_open + (s_axi_arvalid && s_axi_arready)
          - (s_axi_rvalid && s_axi_rready && s_axi_rlast);
      writes_open <= writes_open + (s_axi_awvalid && s_axi_awready)
          - (s_axi_bvalid && s_axi_bready);
      w_open <= w_open + (s_axi_awvalid && s_axi_awready)
          - (s_axi_wvalid && s_axi_wready && s_axi_wlast);
    end
  end

  // Nothing moves before initialization ends
  a_quiet_in_init :
  assert property (disable iff (1'b0) $past(
      !rst_n || !init_done
  ) && rst_n |-> !s_axi_arready && !s_axi_awready && !s_axi_wready && !s_axi_rvalid &&
      !s_axi_bvalid && !fe_op_valid);

  // Hold R and B until accepted
  a_r_hold :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));
  a_b_hold :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  // Respond only to accepted bursts, within the tracker counts
  a_reads_open :
  assert property (reads_open >= 0 && reads_open <= 64);
  a_writes_open :
  assert property (writes_open >= 0 && writes_open <= 32);
  a_r_has_burst :
  assert property (s_axi_rvalid && s_axi_rlast |-> reads_open > 0);
  a_b_has_burst :
  assert property (s_axi_bvalid |-> writes_open > 0);
  a_w_after_aw :
  assert property (s_axi_wvalid && s_axi_wready |-> w_open > 0);

  // Hold the offered op until the tag pipe takes it
  a_op_hold :
  assert property (fe_op_valid && !tp_op_ready && !(tp_cmt_valid && tp_cmt_replay) |=>
      fe_op_valid && $stable(
      fe_op_qid
  ) && $stable(
      fe_op_write
  ) && $stable(
      fe_op_line
  ) && $stable(
      fe_op_slot
  ) && $stable(
      fe_op_half
  ));

  // Keep the entries' room flag equal to the queue's
  a_iq_room :
  assert property (iq_room == !iq_full);

  // Offer a waiting op's set index from a register equal to its entry
  a_iq_index :
  assert property (iq_pending |-> iq_index == iq_issue_line[10:0]);

  // Keep the issue queue pointers ordered
  a_iq_depth :
  assert property (5'(iq_tail - iq_head) <= QDEPTH);
  a_iq_issue :
  assert property (5'(iq_issue - iq_head) <= 5'(iq_tail - iq_head));
  a_op_in_queue :
  assert property (fe_op_valid |-> iq_issue != iq_tail || fe_op_qid == iq_tail[3:0]);
  a_cmt_head :
  assert property (tp_cmt_valid |-> tp_cmt_qid == iq_head[3:0]);
  a_cmt_issued :
  assert property (tp_cmt_valid |-> iq_head != iq_issue);

  // Return data only to a slot that waits for it
  a_ret_slot :
  assert property (dt_ret_valid && !dt_ret_write |->
      rdb_valid[dt_ret_slot] && !rdb_ready[dt_ret_slot]);

  // Kill only a slot whose descriptor is written
  a_kill_slot :
  assert property (rdb_kill_en |-> rdb_valid[rdb_kill_addr] && !rdb_ready[rdb_kill_addr]);

  // Never overfill the free lists or the line queue
  a_rdb_free :
  assert property (rdb_free_count <= 64);
  a_wdb_free :
  assert property (wdb_free_count <= 64);
  a_lq :
  assert property (lq_count <= 4);

  // Keep the precomputed pick and queue flags equal to their sources
  a_rdb_eligible :
  assert property (rdb_eligible == (rdb_valid & rdb_head & rdb_ready));
  a_lq_empty :
  assert property (lq_empty == (lq_count == 3'd0));

  // Keep the copies of the read buffer's second-cycle flag equal to it
  a_rdb_ram2_desc_valid :
  assert property (rdb_ram2_desc_valid == rdb_ram2_valid);
  a_rdb_ram2_data_valid :
  assert property (rdb_ram2_data_valid == rdb_ram2_valid);

  // Keep the tracker at the W pointer equal to the order table
  a_w_order_trk :
  assert property (w_order_avail |-> w_order_trk == w_order_lookup);

  // Keep the staged head's tracker equal to the staged entry at the read pointer
  a_w_stg_head :
  assert property (w_stg_any |-> w_stg_head == w_stg_lookup);

  // Keep the staged flags equal to the pointer compares
  a_w_stg_empty :
  assert property (w_stg_empty == (w_stg_count == 7'd0));
  a_w_stg_one :
  assert property (w_stg_one == (w_stg_count == 7'd1));

  // Promote exactly the successor of a buffer pick, unless it is linked in that cycle
  a_rdb_follow :
  assert property (rdb_follow == ((rdb_ram_pick && rdb_pick_has_succ && !rdb_pick_linking) ?
      (`AKG_SLOTS'(1) << rdb_pick_succ) : '0));

  // Find the registered pick's successor already at the head
  a_rdb_head_kept :
  assert property (rdb_buffer_picked && rdb_picked_has_succ && !$past(
      rdb_pick_linking
  ) |-> rdb_head[rdb_picked_succ]);

  a_err_class :
  assert property (fe_err_valid |-> fe_err_code == `AKG_ERR_MALFORMED);

  // Never read a buffer row in the cycle it is written
  a_rdb_collision :
  assert property (!(rdb_rd_en && rdb_wr_en && rdb_rd_addr == rdb_wr_addr));

  a_wdb_collision :
  assert property (!(wdb_rd_en && wdb_wr_en && wdb_rd_addr == wdb_wr_addr));

  // Report every checked read with an error, uncorrectable first
  a_rdb_event :
  assert property (rdb_check && (rdb_ue || rdb_ce) |=> fe_rdb_err_valid &&
      fe_rdb_err_code == ($past(rdb_ue) ? ERR_RDB_UE : ERR_BUF_CE));

  a_rdb_event_source :
  assert property (fe_rdb_err_valid |-> $past(rdb_check && (rdb_ue || rdb_ce)));

  a_wdb_event :
  assert property (wdb_check && (wdb_ue || wdb_ce) |=> fe_wdb_err_valid &&
      fe_wdb_err_code == ($past(wdb_ue) ? ERR_WDB_UE : ERR_BUF_CE));

  a_wdb_event_source :
  assert property (fe_wdb_err_valid |-> $past(wdb_check && (wdb_ue || wdb_ce)));

endmodule
