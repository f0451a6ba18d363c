// Tag pipe commit monitor
`include "akg_defs.vh"

module akg_commit_monitor #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS)
) (
    input wire clk,
    input wire rst_n,

    input wire fe_op_valid,
    input wire tp_op_ready,
    input wire [`AKG_QID_W-1:0] fe_op_qid,
    input wire [`AKG_LINE_W-1:0] fe_op_line,
    input wire fe_op_write,
    input wire [`AKG_PART_W-1:0] fe_op_part,
    input wire [`AKG_PART_W-1:0] fe_op_alloc_part,
    input wire fe_op_stash,
    input wire [1:0] fe_op_half_full,
    input wire tp_fill_grant,
    input wire [MSHR_W-1:0] ms_fill_idx,
    input wire rp_t3_err,

    input wire tp_cmt_valid,
    input wire [`AKG_QID_W-1:0] tp_cmt_qid,
    input wire tp_cmt_replay,
    input wire tp_cmt_park,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,

    input wire tp_dop_valid,
    input wire [`AKG_DOP_W-1:0] tp_dop_kind,
    input wire [SET_W-1:0] tp_dop_set,
    input wire [WAY_W-1:0] tp_dop_way,
    input wire tp_dop_noalloc,
    input wire [1:0] tp_dop_resp,

    input wire tp_ms_alloc_valid,
    input wire [MSHR_W-1:0] tp_ms_alloc_idx,
    input wire [`AKG_LINE_W-1:0] tp_ms_alloc_line,
    input wire [WAY_W-1:0] tp_ms_alloc_way,
    input wire tp_ms_alloc_noalloc,
    input wire tp_ms_alloc_fetch,
    input wire tp_ms_alloc_write,
    input wire tp_ms_merge_valid,
    input wire [MSHR_W-1:0] tp_ms_merge_idx,
    input wire tp_ms_merge_write,

    input wire tp_wb_alloc_valid,
    input wire [WBUF_W-1:0] tp_wb_alloc_idx,
    input wire [`AKG_LINE_W-1:0] tp_wb_alloc_line,
    input wire tp_wb_alloc_wthru,

    input wire tp_rp_upd_valid,
    input wire tp_rp_upd_promote,
    input wire [WAY_W-1:0] tp_rp_upd_way,
    input wire tp_rp_upd_alloc,

    input wire [1:0] rg_mt_op,
    input wire tp_mt_done_acted,
    input wire [WAY_W-1:0] tp_mt_done_way,
    input wire tp_rt_done_acted,
    input wire tp_tag_lost_valid,
    input wire [WAY_W-1:0] tp_tag_lost_way,
    input wire [`AKG_LINE_W-SET_W-1:0] tp_dop_tag,

    input wire m_axi_bvalid,
    input wire m_axi_bready,
    input wire [`AKG_MID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp
);
  import akg_dv_pkg::*;

  localparam bit [1:0] MT_OP_CLEAN = 2'd1;

  longint unsigned cycle = 0;

  // Spot a tag write that leaves a valid way invalid
  // A step or a retire carries its way on the data op way and its line's tag on the data op
  // tag even when it issues no data op. A lost tag has no line left, so only its set is given.
  wire step_inval = tp_mt_done_acted && (rg_mt_op != MT_OP_CLEAN);
  wire inv_valid = step_inval || tp_rt_done_acted || tp_tag_lost_valid;
  wire [1:0] inv_cause = tp_tag_lost_valid ? AKG_INV_TAG_LOST : tp_rt_done_acted ? AKG_INV_RETIRE :
      AKG_INV_MAINT;
  wire [WAY_W-1:0] inv_way = tp_tag_lost_valid ? tp_tag_lost_way :
      tp_rt_done_acted ? tp_dop_way : tp_mt_done_way;
  wire [`AKG_LINE_W-1:0] inv_line = tp_tag_lost_valid ? {{(`AKG_LINE_W - SET_W) {1'b0}}, tp_dop_set} :
      {tp_dop_tag, tp_dop_set};

  // Sample every cycle in the middle of the clock, when the commit side has settled
  always @(negedge clk) begin
    akg_commit_rec r;
    cycle <= cycle + 1;
    if (rst_n !== 1'b1) akg_commit_hub::publish_reset();
    if (rst_n !== 1'b1) akg_repl_model::observe_reset();
    else begin
      r = '{default: 0};
      r.cycle = cycle;
      r.op_enter = fe_op_valid && tp_op_ready;
      r.qid = fe_op_qid;
      r.line = fe_op_line;
      r.write = fe_op_write;
      r.part = fe_op_part;
      r.alloc_part = fe_op_alloc_part;
      r.stash = fe_op_stash;
      r.half_full = fe_op_half_full;
      r.fill_enter = tp_fill_grant;
      r.fill_idx = ms_fill_idx;
      r.t3_err = rp_t3_err;
      r.cmt_valid = tp_cmt_valid;
      r.cmt_qid = tp_cmt_qid;
      r.cmt_replay = tp_cmt_replay;
      r.cmt_park = tp_cmt_park;
      r.fill_cmt = tp_fill_cmt_valid;
      r.fill_cmt_idx = tp_fill_cmt_idx;
      r.dop_valid = tp_dop_valid;
      r.dop_kind = tp_dop_kind;
      r.dop_set = tp_dop_set;
      r.dop_way = tp_dop_way;
      r.dop_noalloc = tp_dop_noalloc;
      r.dop_resp = tp_dop_resp;
      r.ms_alloc = tp_ms_alloc_valid;
      r.ms_alloc_idx = tp_ms_alloc_idx;
      r.ms_alloc_line = tp_ms_alloc_line;
      r.ms_alloc_way = tp_ms_alloc_way;
      r.ms_alloc_noalloc = tp_ms_alloc_noalloc;
      r.ms_alloc_fetch = tp_ms_alloc_fetch;
      r.ms_alloc_write = tp_ms_alloc_write;
      r.ms_merge = tp_ms_merge_valid;
      r.ms_merge_idx = tp_ms_merge_idx;
      r.ms_merge_write = tp_ms_merge_write;
      r.wb_alloc = tp_wb_alloc_valid;
      r.wb_alloc_idx = tp_wb_alloc_idx;
      r.wb_alloc_line = tp_wb_alloc_line;
      r.wb_alloc_wthru = tp_wb_alloc_wthru;
      r.upd_valid = tp_rp_upd_valid;
      r.upd_promote = tp_rp_upd_promote;
      r.upd_way = tp_rp_upd_way;
      r.upd_alloc = tp_rp_upd_alloc;
      r.m_b_valid = m_axi_bvalid && m_axi_bready;
      r.m_b_id = m_axi_bid;
      r.m_b_resp = m_axi_bresp;
      r.inv_valid = inv_valid;
      r.inv_set = tp_dop_set;
      r.inv_way = inv_way;
      r.inv_line = inv_line;
      r.inv_cause = inv_cause;
      assert ($onehot0({step_inval, tp_rt_done_acted, tp_tag_lost_valid}))
      else $error("commit monitor: two invalidations in one cycle");
      akg_repl_model::observe(r);
      akg_commit_hub::publish(r);
    end
  end
endmodule
