// Tag pipe and miss path proof harness
`include "akg_defs.vh"

module akg_pipe_formal #(
    parameter WAYS = 8,
    parameter SETS = 4,
    parameter MSHRS = 4,
    parameter WBUFS = 2,
    parameter PARTS = 2,
    parameter FREE_BOUND = 24,
    parameter TAG_FREE = 0
) (
    input wire clk,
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
    input wire [PARTS*(WAYS/4)-1:0] rg_gmask,
    input wire [3:0] rg_flt_clear,
    input wire rg_flt_ovf_clear,
    input wire dt_hold_req,
    input wire m_axi_arready,
    input wire [`AKG_MID_W-1:0] m_axi_rid,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`AKG_MID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire dt_wb_valid,
    input wire [$clog2(WBUFS)-1:0] dt_wb_idx,
    input wire dt_wb_poison,
    input wire [7:0] dt_wb_words,
    input wire dt_wb_rd_valid,
    input wire [$clog2(WBUFS)-1:0] dt_wb_rd_idx,
    input wire dt_wb_cmp_ready,
    input wire [$clog2(MSHRS)-1:0] watch_mshr,
    input wire [`AKG_LINE_W-1:0] watch_line,
    input wire [$clog2(WAYS)-1:0] watch_way
);

  localparam LINE_W = `AKG_LINE_W;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam GROUPS = WAYS / 4;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUFS);
  localparam TAG_W = LINE_W - SET_W;
  localparam ENTRY_W = TAG_W + 2;

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // Start the MSHR unit's own reset copy low with the port
  always @* if (init_reg) assume (!u_mshr.reset_n_reg);

  // Tag pipe ports
  wire tp_op_ready;
  wire tp_cmt_valid;
  wire [`AKG_QID_W-1:0] tp_cmt_qid;
  wire tp_cmt_replay;
  wire tp_rp_rd_valid;
  wire [SET_W-1:0] tp_rp_rd_set;
  wire [GROUPS-1:0] tp_rp_t3_group_mask;
  wire [WAYS-1:0] tp_rp_t3_rsv;
  wire [WAYS-1:0] tp_rp_t3_dirty;
  wire rp_t3_victim_valid;
  wire [WAY_W-1:0] rp_t3_victim_way;
  wire rp_t3_victim_dirty;
  wire rp_t3_err;
  wire tp_rp_upd_valid;
  wire tp_rp_upd_promote;
  wire [WAY_W-1:0] tp_rp_upd_way;
  wire tp_rp_upd_alloc;
  wire rp_init_done;
  wire tp_init_done;
  wire tp_t1_valid;
  wire [LINE_W-1:0] tp_t1_line;

  // MSHR ports
  wire ms_t2_hit;
  wire [MSHR_W-1:0] ms_t2_idx;
  wire ms_t2_closed;
  wire ms_t2_full;
  wire ms_t2_has_read;
  wire ms_t2_noalloc;
  wire [WAYS-1:0] ms_t2_rsv;
  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire tp_ms_alloc_valid;
  wire [MSHR_W-1:0] tp_ms_alloc_idx;
  wire [LINE_W-1:0] tp_ms_alloc_line;
  wire [WAY_W-1:0] tp_ms_alloc_way;
  wire tp_ms_alloc_noalloc;
  wire tp_ms_alloc_fetch;
  wire tp_ms_alloc_write;
  wire [`AKG_SLOT_W-1:0] tp_ms_alloc_slot;
  wire tp_ms_merge_valid;
  wire [MSHR_W-1:0] tp_ms_merge_idx;
  wire tp_ms_merge_write;
  wire [`AKG_SLOT_W-1:0] tp_ms_merge_slot;
  wire ms_fill_valid;
  wire [MSHR_W-1:0] ms_fill_idx;
  wire [LINE_W-1:0] ms_fill_line;
  wire [WAY_W-1:0] ms_fill_way;
  wire ms_fill_dirty;
  wire [1:0] ms_fill_resp;
  wire ms_fill_noalloc;
  wire tp_fill_grant;
  wire tp_fill_cmt_valid;
  wire [MSHR_W-1:0] tp_fill_cmt_idx;
  wire ms_cmt_promote;
  wire [2:0] ms_cmt_ntgt;
  wire ms_fetch_valid;
  wire [MSHR_W-1:0] ms_fetch_idx;
  wire ms_fetch_taken;
  wire [LINE_W-1:0] ms_fetch_taken_line;
  wire [LINE_W-1:0] ms_fetch_kept_line;

  // Write-back buffer ports
  wire wb_fetch_ready;
  wire wb_ms_r_valid;
  wire [MSHR_W-1:0] wb_ms_r_idx;
  wire wb_ms_r_last;
  wire [`AKG_BEAT_W-1:0] wb_ms_r_data;
  wire [1:0] wb_ms_r_resp;
  wire wb_t2_hit;
  wire [WBUF_W-1:0] wb_t2_idx;
  wire wb_t2_fwd;
  wire wb_free_valid;
  wire [WBUF_W-1:0] wb_free_idx;
  wire tp_wb_alloc_valid;
  wire [WBUF_W-1:0] tp_wb_alloc_idx;
  wire [LINE_W-1:0] tp_wb_alloc_line;
  wire tp_wb_alloc_wthru;
  wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot;
  wire wb_fail_valid;
  wire [LINE_W-1:0] wb_fail_line;
  wire [`AKG_MID_W-1:0] m_axi_arid;
  wire m_axi_arvalid;
  wire [`AKG_MID_W-1:0] m_axi_awid;
  wire m_axi_awvalid;
  wire m_axi_wlast;
  wire m_axi_wvalid;

  // Units
  akg_tagpipe #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) u_tagpipe (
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
      .tp_cmt_park(),
      .tp_unpark(),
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
      .tp_dop_valid(),
      .tp_dop_kind(),
      .tp_dop_set(),
      .tp_dop_way(),
      .tp_dop_slot(),
      .tp_dop_write(),
      .tp_dop_half(),
      .tp_dop_half_full(),
      .tp_dop_resp(),
      .tp_dop_mshr(),
      .tp_dop_wbuf(),
      .tp_dop_noalloc(),
      .tp_dop_tag(),
      .tp_dop_dirty(),
      .dt_hold_req(dt_hold_req),
      .tp_init_done(tp_init_done),
      .rg_gmask(rg_gmask),
      .rg_mt_valid(1'b0),
      .rg_mt_op(2'd0),
      .rg_mt_set({SET_W{1'b0}}),
      .rg_mt_ways({WAYS{1'b0}}),
      .rg_mt_range(1'b0),
      .rg_mt_lo({LINE_W{1'b0}}),
      .rg_mt_hi({LINE_W{1'b0}}),
      .rg_mt_wb_claim(1'b0),
      .tp_mt_ready(),
      .tp_mt_done_valid(),
      .tp_mt_done_acted(),
      .tp_mt_done_wback(),
      .tp_mt_done_more(),
      .tp_mt_done_wait_wb(),
      .tp_mt_done_way(),
      .tp_mt_done_ms(),
      .dt_rt_valid(1'b0),
      .dt_rt_set({SET_W{1'b0}}),
      .dt_rt_way({WAY_W{1'b0}}),
      .dt_rt_tag({TAG_W{1'b0}}),
      .dt_rt_any(1'b0),
      .dt_rt_room(1'b1),
      .tp_rt_ready(),
      .tp_rt_done_valid(),
      .tp_rt_done_retry(),
      .tp_rt_done_acted(),
      .tp_rt_done_wb(),
      .tp_tag_lost_valid(),
      .tp_tag_lost_way(),
      .wb_fail_valid(wb_fail_valid),
      .wb_fail_line(wb_fail_line),
      .rg_flt_clear(rg_flt_clear),
      .rg_flt_ovf_clear(rg_flt_ovf_clear),
      .tp_flt_valid(),
      .tp_flt_line(),
      .tp_flt_ovf(),
      .tp_flt_drop_line(),
      .tp_evt_valid(),
      .tp_evt_part(),
      .tp_evt_hit(),
      .tp_evt_evict(),
      .tp_evt_wback(),
      .tp_tag_err_valid(),
      .tp_tag_err_code(),
      .tp_tag_err_addr(),
      .tp_state_err_valid(),
      .tp_state_err_code(),
      .tp_state_err_addr(),
      .tp_flt_err_valid(),
      .tp_flt_err_code(),
      .tp_flt_err_addr()
  );

  akg_repl #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) u_repl (
      .clk(clk),
      .rst_n(rst_n),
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
      .rp_init_done(rp_init_done)
  );

  akg_mshr #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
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
      .ms_dt_fill_valid(),
      .ms_dt_fill_ntgt(),
      .ms_dt_fill_tgt_write(),
      .ms_dt_fill_tgt_slot(),
      .ms_dt_fill_resp(),
      .ms_dt_fill_data(),
      .ms_dt_fill_ue(),
      .ms_dt_fill_nofetch(),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(ms_fetch_taken),
      .ms_fetch_taken_line(ms_fetch_taken_line),
      .ms_fetch_kept_line(ms_fetch_kept_line),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_ms_r_last(wb_ms_r_last),
      .wb_ms_r_data(wb_ms_r_data),
      .wb_ms_r_resp(wb_ms_r_resp),
      .ms_err_valid(),
      .ms_err_code(),
      .ms_err_addr()
  );

  akg_wbuf #(
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata({`AKG_BEAT_W{1'b0}}),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(),
      .m_axi_awlen(),
      .m_axi_awsize(),
      .m_axi_awburst(),
      .m_axi_awlock(),
      .m_axi_awcache(),
      .m_axi_awprot(),
      .m_axi_awqos(),
      .m_axi_awuser(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(),
      .m_axi_wstrb(),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(),
      .tp_t1_valid(tp_t1_valid),
      .tp_t1_line(tp_t1_line),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(ms_fetch_taken),
      .ms_fetch_taken_line(ms_fetch_taken_line),
      .ms_fetch_kept_line(ms_fetch_kept_line),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_ms_r_last(wb_ms_r_last),
      .wb_ms_r_data(wb_ms_r_data),
      .wb_ms_r_resp(wb_ms_r_resp),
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
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_data({`AKG_LINE_BITS{1'b0}}),
      .dt_wb_strb({64{1'b1}}),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_words(dt_wb_words),
      .dt_wb_drop(1'b0),
      .dt_wb_rd_valid(dt_wb_rd_valid),
      .dt_wb_rd_idx(dt_wb_rd_idx),
      .wb_dt_rd_data(),
      .wb_dt_rd_ue(),
      .wb_dt_rd_wait(),
      .wb_dt_cmp_valid(),
      .wb_dt_cmp_slot(),
      .wb_dt_cmp_resp(),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .wb_busy(),
      .wb_free_pulse(),
      .wb_fail_valid(wb_fail_valid),
      .wb_fail_line(wb_fail_line),
      .wb_fill_err_valid(),
      .wb_fill_err_code(),
      .wb_fill_err_addr(),
      .wb_wr_err_valid(),
      .wb_wr_err_code(),
      .wb_wr_err_addr(),
      .wb_ram_err_valid(),
      .wb_ram_err_code(),
      .wb_ram_err_addr()
  );

  // Memory answers only what was asked
  reg [1:0] beats_left_reg[0:MSHRS-1];
  reg [WBUFS-1:0] aw_open_reg;
  reg [WBUFS-1:0] w_done_reg;
  reg [WBUF_W-1:0] aw_order_reg[0:WBUFS-1];
  reg [WBUF_W:0] aw_count_reg;
  wire [MSHR_W-1:0] r_idx = m_axi_rid[MSHR_W-1:0];
  wire [WBUF_W-1:0] b_idx = m_axi_bid[WBUF_W-1:0];
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;

  // Order data beats by when each address is first presented, since W need not wait for AWREADY
  reg aw_held_reg;
  wire aw_new = m_axi_awvalid && !aw_held_reg;

  always @(posedge clk) aw_held_reg <= rst_n && m_axi_awvalid && !m_axi_awready;
  wire w_end = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire [WBUF_W-1:0] w_owner = aw_order_reg[0];
  integer m;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (m = 0; m < MSHRS; m = m + 1) beats_left_reg[m] <= 2'd0;
      aw_open_reg <= {WBUFS{1'b0}};
      w_done_reg <= {WBUFS{1'b0}};
      aw_count_reg <= {(WBUF_W + 1) {1'b0}};
    end else begin
      if (m_axi_rvalid) beats_left_reg[r_idx] <= beats_left_reg[r_idx] - 2'd1;
      if (ar_hs) beats_left_reg[m_axi_arid[MSHR_W-1:0]] <= 2'd2;
      if (m_axi_bvalid) begin
        aw_open_reg[b_idx] <= 1'b0;
        w_done_reg[b_idx]  <= 1'b0;
      end
      if (w_end) w_done_reg[w_owner] <= 1'b1;
      if (aw_hs) aw_open_reg[m_axi_awid[WBUF_W-1:0]] <= 1'b1;
      aw_count_reg <= aw_count_reg + {{WBUF_W{1'b0}}, aw_new} - {{WBUF_W{1'b0}}, w_end};
    end
  end

  // Keep write addresses in order for the data beats
  always @(posedge clk) begin
    if (w_end) begin
      for (m = 0; m < WBUFS - 1; m = m + 1) aw_order_reg[m] <= aw_order_reg[m+1];
      if (aw_new) aw_order_reg[aw_count_reg-1] <= m_axi_awid[WBUF_W-1:0];
    end else if (aw_new) aw_order_reg[aw_count_reg] <= m_axi_awid[WBUF_W-1:0];
  end

  // Memory and data unit rules
  always @* begin
    if (rst_n) begin
      if (m_axi_rvalid)
        assume (m_axi_rid < MSHRS && beats_left_reg[r_idx] != 2'd0 &&
                m_axi_rlast == (beats_left_reg[r_idx] == 2'd1));
      if (m_axi_bvalid) assume (m_axi_bid < WBUFS && aw_open_reg[b_idx] && w_done_reg[b_idx]);
      if (dt_wb_valid) assume (u_wbuf.valid_reg[dt_wb_idx] && !u_wbuf.arrived_reg[dt_wb_idx]);
      if (dt_wb_valid) assume (dt_wb_words != 8'h00);
    end
  end

`ifdef CHECK_UNIQUE
  // Follow one line and one way, both chosen freely
  reg [LINE_W-1:0] watch_line_reg;
  reg [WAY_W-1:0] watch_way_reg;
  wire [SET_W-1:0] watch_set = watch_line_reg[SET_W-1:0];
  wire [TAG_W-1:0] watch_tag = watch_line_reg[LINE_W-1:SET_W];

  always @(posedge clk) begin
    watch_line_reg <= watch_line;
    watch_way_reg  <= watch_way;
  end

  always @* if (rst_n) assume (watch_line == watch_line_reg && watch_way == watch_way_reg);

  // Draw tags from 2**TAG_FREE values when TAG_FREE is set
  // Tags are only stored, encoded, decoded and compared for equality, so a bounded run that
  // names no more distinct tags than that loses nothing. Fewer free bits keep the compares small.
  generate
    if (TAG_FREE != 0) begin : g_tag_pool
      always @* begin
        assume (watch_line[LINE_W-1:SET_W+TAG_FREE] == 0);
        assume (!fe_op_valid || fe_op_line[LINE_W-1:SET_W+TAG_FREE] == 0);
      end
    end
  endgenerate

  // Read the followed set from every tag RAM
  wire [ENTRY_W-1:0] tag_entry[0:WAYS-1];
  genvar gw;

  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : g_way
      assign tag_entry[gw] = u_tagpipe.u_array.g_way[gw].u_ram.mem[watch_set][ENTRY_W-1:0];
    end
  endgenerate

  // Count the holders of the line and the MSHRs that reserve the way
  // A reserved way still shows its victim's tag, and from the grant the fill's, so it holds
  // nothing until the fill commits and frees the MSHR.
  wire walked = u_tagpipe.walk_done_reg || watch_set < u_tagpipe.walk_set_reg;
  reg [WAYS-1:0] reserved;
  reg [3:0] holders;
  reg [3:0] reservers;
  integer a;
  integer b;

  always @* begin
    reserved = {WAYS{1'b0}};
    holders = 4'd0;
    reservers = 4'd0;
    for (b = 0; b < MSHRS; b = b + 1) begin
      if (u_mshr.valid_reg[b] && !u_mshr.noalloc_reg[b] &&
          u_mshr.line_reg[b][SET_W-1:0] == watch_set)
        reserved[u_mshr.way_reg[b]] = 1'b1;
      if (u_mshr.valid_reg[b] && !u_mshr.noalloc_reg[b] &&
          u_mshr.line_reg[b][SET_W-1:0] == watch_set && u_mshr.way_reg[b] == watch_way_reg)
        reservers = reservers + 4'd1;
      if (u_mshr.valid_reg[b] && u_mshr.line_reg[b] == watch_line_reg) holders = holders + 4'd1;
    end
    for (a = 0; a < WAYS; a = a + 1)
      if (walked && tag_entry[a][ENTRY_W-2] && !reserved[a] && tag_entry[a][TAG_W-1:0] == watch_tag)
        holders = holders + 4'd1;
    for (b = 0; b < WBUFS; b = b + 1)
      if (u_wbuf.valid_reg[b] && u_wbuf.line_reg[b] == watch_line_reg) holders = holders + 4'd1;
  end

  // A line lives in at most one way, MSHR or write-back entry
  always @* begin
    if (rst_n) begin
      assert (holders <= 4'd1);
      assert (reservers <= 4'd1);
    end
  end
`endif

`ifdef CHECK_COMMIT
  // Follow every front op from its grant to its report or its cancel
  reg [3:0] op_valid_reg;
  reg [3:0] op_dropped_reg;
  reg [`AKG_QID_W-1:0] op_qid_reg[0:3];
  wire replay = tp_cmt_valid && tp_cmt_replay;

  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg <= 4'b0000;
      op_dropped_reg <= 4'b0000;
    end else begin
      op_valid_reg <= {op_valid_reg[2:0], tp_op_ready};
      op_dropped_reg <= {op_dropped_reg[2:0] | {3{replay}}, replay};
    end
  end

  always @(posedge clk) begin
    op_qid_reg[0] <= fe_op_qid;
    op_qid_reg[1] <= op_qid_reg[0];
    op_qid_reg[2] <= op_qid_reg[1];
    op_qid_reg[3] <= op_qid_reg[2];
  end

  wire reported = op_valid_reg[3] && !op_dropped_reg[3];
  wire committed = u_tagpipe.t4_commit;
  wire replayed = u_tagpipe.t4_replay_any;
  wire killed = u_tagpipe.u_lookup.u_commit.t4_kill;

  // Report each op four cycles after its grant with exactly one outcome
  always @* begin
    if (rst_n) begin
      assert (tp_cmt_valid == reported);
      if (reported) assert (tp_cmt_qid == op_qid_reg[3]);
      if (tp_cmt_valid) assert ({committed, replayed, killed} == 3'b100 ||
                                {committed, replayed, killed} == 3'b010 ||
                                {committed, replayed, killed} == 3'b001);
      if (!tp_cmt_valid) assert (!committed && !replayed);
      if (tp_ms_alloc_valid || tp_ms_merge_valid || (tp_wb_alloc_valid && tp_wb_alloc_wthru))
        assert (committed);
    end
  end

  // Pipeline state that makes the report inductive
  always @* begin
    if (rst_n) begin
      assert (u_tagpipe.t1_front == (op_valid_reg[0] && !op_dropped_reg[0]));
      assert (u_tagpipe.t2_front == (op_valid_reg[1] && !op_dropped_reg[1]));
      assert (u_tagpipe.t3_front == (op_valid_reg[2] && !op_dropped_reg[2]));
      assert (u_tagpipe.t4_front == (op_valid_reg[3] && !op_dropped_reg[3]));
      if (u_tagpipe.t1_front) assert (u_tagpipe.t1_op[`AKG_QID_W-1:0] == op_qid_reg[0]);
      if (u_tagpipe.t2_front) assert (u_tagpipe.t2_op[`AKG_QID_W-1:0] == op_qid_reg[1]);
      if (u_tagpipe.t3_front) assert (u_tagpipe.t3_op[`AKG_QID_W-1:0] == op_qid_reg[2]);
    end
  end
`endif

`ifdef CHECK_LIVE
  // Follow one MSHR from its answer to its fill commit
  reg [MSHR_W-1:0] watch_reg;
  reg pending_reg;
  reg [5:0] age_reg;
  wire dt_owed = u_tagpipe.u_arb.dt_hold_reg != 3'd0;
  wire answered = (wb_ms_r_valid && wb_ms_r_last && wb_ms_r_idx == watch_reg &&
                   u_mshr.fetch_reg[watch_reg]) ||
      (tp_ms_alloc_valid && !tp_ms_alloc_fetch && tp_ms_alloc_idx == watch_reg);
  wire freed = tp_fill_cmt_valid && tp_fill_cmt_idx == watch_reg;

  always @(posedge clk) watch_reg <= watch_mshr;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      age_reg <= 6'd0;
    end else if (answered) begin
      pending_reg <= 1'b1;
      age_reg <= 6'd0;
    end else if (pending_reg) begin
      if (freed) pending_reg <= 1'b0;
      if (!dt_owed && age_reg != 6'h3f) age_reg <= age_reg + 6'd1;
    end
  end

  // Beats and merges reach only entries that can take them
  always @* begin
    if (rst_n) begin
      assume (watch_mshr == watch_reg);
      if (wb_ms_r_valid) assume (u_mshr.valid_reg[wb_ms_r_idx] && u_mshr.fetch_reg[wb_ms_r_idx]);
      if (tp_ms_merge_valid)
        assume (u_mshr.valid_reg[tp_ms_merge_idx] && !u_mshr.closed_reg[tp_ms_merge_idx] &&
                u_mshr.ntgt_reg[tp_ms_merge_idx] < 3'd4);
    end
  end

  // Commit the fill within the bound, counting no cycle owed to the data unit
  always @* begin
    if (rst_n && pending_reg) begin
      assert (u_mshr.valid_reg[watch_reg]);
      assert (age_reg < FREE_BOUND);
    end
  end

  // Locate every entry in the fill queue and in the tag pipe
  localparam PTR_W = $clog2(MSHRS);
  wire [PTR_W-1:0] queue_head = u_mshr.u_fill_queue.head_reg;
  wire [PTR_W:0] queue_count = u_mshr.u_fill_queue.count_reg;
  wire queue_out = u_mshr.u_fill_queue.out_valid_reg;
`include "akg_tagpipe_op.vh"
  wire [3:0] pipe_fill = {u_tagpipe.t4_fill, u_tagpipe.t3_fill, u_tagpipe.t2_fill, u_tagpipe.t1_fill};
  wire [MSHR_W-1:0] pipe_idx[0:3];
  assign pipe_idx[0] = u_tagpipe.t1_op[P_MIDX+:MSHR_W];
  assign pipe_idx[1] = u_tagpipe.t2_op[P_MIDX+:MSHR_W];
  assign pipe_idx[2] = u_tagpipe.t3_op[P_MIDX+:MSHR_W];
  assign pipe_idx[3] = u_tagpipe.t4_op[P_MIDX+:MSHR_W];
  wire [3:0] pipe_front = {u_tagpipe.t4_front, u_tagpipe.t3_front, u_tagpipe.t2_front, u_tagpipe.t1_front};
  reg [2:0] queued[0:MSHRS-1];
  reg [2:0] piped[0:MSHRS-1];
  reg [PTR_W-1:0] slot;
  reg [3:0] watch_place;
  reg [3:0] watch_stage;
  reg [2:0] fills_piped;
  reg [2:0] fronts;
  integer i;
  integer j;

  always @* begin
    watch_place = 4'd0;
    watch_stage = 4'd0;
    fills_piped = 3'd0;
    fronts = 3'd0;
    for (j = 0; j < 4; j = j + 1) begin
      if (pipe_fill[j]) fills_piped = fills_piped + 3'd1;
      if (pipe_front[j]) fronts = fronts + 3'd1;
      if (pipe_fill[j] && pipe_idx[j] == watch_reg) watch_stage = j + 1;
    end
    for (i = 0; i < MSHRS; i = i + 1) begin
      queued[i] = (queue_out && ms_fill_idx == i) ? 3'd1 : 3'd0;
      piped[i] = 3'd0;
      for (j = 0; j < MSHRS; j = j + 1) begin
        slot = queue_head + j[PTR_W-1:0];
        if (j < queue_count && u_mshr.u_fill_queue.store_reg[slot] == i) begin
          queued[i] = queued[i] + 3'd1;
          if (i == watch_reg) watch_place = j + 1;
        end
      end
      for (j = 0; j < 4; j = j + 1) if (pipe_fill[j] && pipe_idx[j] == i) piped[i] = piped[i] + 3'd1;
    end
  end

  // Bound the cycles left to the watched entry's commit
  // Every fill ahead can owe three bubbles after its commit and every front op in the pipe two.
  wire [7:0] holds_left = u_tagpipe.u_arb.fill_hold_reg + 8'd3 * (fills_piped + watch_place) +
      8'd2 * fronts + u_tagpipe.u_arb.write_hold_reg;
  wire [7:0] cycles_left = (watch_stage != 4'd0) ? 8'd4 - watch_stage :
      holds_left + watch_place + 8'd4;

  // Invariants that make the bound inductive
  reg settled_reg;

  // The MSHR unit leaves reset a cycle after the port, through its own reset copy
  always @(posedge clk) settled_reg <= rst_n && u_mshr.reset_n_reg;

  always @* begin
    if (rst_n) begin
      assert (!u_tagpipe.t1_sys && !u_tagpipe.t2_sys && !u_tagpipe.t3_sys);
      if (!u_tagpipe.tp_init_done)
        assert (u_mshr.valid_reg == {MSHRS{1'b0}} && pipe_front == 4'd0 && pipe_fill == 4'd0);
      assert (queue_count <= MSHRS);
      assert (u_mshr.u_fill_queue.tail_reg == queue_head + queue_count[PTR_W-1:0]);
      if (queue_count != 0) assert (queue_out);
      if (settled_reg) assert (ms_free_valid == !(&u_mshr.valid_reg));
      if (ms_free_valid) assert (!u_mshr.valid_reg[ms_free_idx]);
      assert (u_tagpipe.u_arb.fill_hold_reg + 3 * fills_piped <= 12);
      for (i = 0; i < MSHRS; i = i + 1) begin
        assert (queued[i] <= 3'd1 && piped[i] <= 3'd1);
        if (u_mshr.valid_reg[i]) assert (u_mshr.ntgt_reg[i] <= 3'd4);
        if (queued[i] != 3'd0)
          assert (u_mshr.valid_reg[i] && !u_mshr.fetch_reg[i] && !u_mshr.closed_reg[i]);
        if (piped[i] != 3'd0)
          assert (u_mshr.valid_reg[i] && u_mshr.closed_reg[i] && !u_mshr.fetch_reg[i]);
        if (u_mshr.valid_reg[i] && u_mshr.closed_reg[i]) assert (piped[i] != 3'd0);
      end
      if (pending_reg) begin
        assert (u_tagpipe.tp_init_done);
        assert (queued[watch_reg] != 3'd0 || piped[watch_reg] != 3'd0);
        assert (age_reg + cycles_left < FREE_BOUND);
      end
    end
  end
`endif

`ifdef COVER_MERGE
  // Reach a write merged into the offered fill entry while its grant waits
  always @* if (rst_n) cover (tp_ms_merge_valid && tp_ms_merge_write && tp_ms_merge_idx == ms_fill_idx &&
                              ms_fill_valid && !tp_fill_grant);
`endif

endmodule
