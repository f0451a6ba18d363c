// Cache slice top level
`include "akg_defs.vh"

module akg_slc #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire [`AKG_SID_W-1:0] s_axi_awid,
    input  wire [`AKG_ADDR_W-1:0] s_axi_awaddr,
    input  wire [7:0] s_axi_awlen,
    input  wire [2:0] s_axi_awsize,
    input  wire [1:0] s_axi_awburst,
    input  wire s_axi_awlock,
    input  wire [3:0] s_axi_awcache,
    input  wire [2:0] s_axi_awprot,
    input  wire [3:0] s_axi_awqos,
    input  wire [4:0] s_axi_awuser,
    input  wire s_axi_awvalid,
    output wire s_axi_awready,
    input  wire [`AKG_BEAT_W-1:0] s_axi_wdata,
    input  wire [31:0] s_axi_wstrb,
    input  wire s_axi_wlast,
    input  wire s_axi_wvalid,
    output wire s_axi_wready,
    output wire [`AKG_SID_W-1:0] s_axi_bid,
    output wire [1:0] s_axi_bresp,
    output wire s_axi_bvalid,
    input  wire s_axi_bready,
    input  wire [`AKG_SID_W-1:0] s_axi_arid,
    input  wire [`AKG_ADDR_W-1:0] s_axi_araddr,
    input  wire [7:0] s_axi_arlen,
    input  wire [2:0] s_axi_arsize,
    input  wire [1:0] s_axi_arburst,
    input  wire s_axi_arlock,
    input  wire [3:0] s_axi_arcache,
    input  wire [2:0] s_axi_arprot,
    input  wire [3:0] s_axi_arqos,
    input  wire [1:0] s_axi_aruser,
    input  wire s_axi_arvalid,
    output wire s_axi_arready,
    output wire [`AKG_SID_W-1:0] s_axi_rid,
    output wire [`AKG_BEAT_W-1:0] s_axi_rdata,
    output wire [1:0] s_axi_rresp,
    output wire s_axi_rlast,
    output wire s_axi_rvalid,
    input  wire s_axi_rready,
    output wire [`AKG_MID_W-1:0] m_axi_arid,
    output wire [`AKG_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire m_axi_arlock,
    output wire [3:0] m_axi_arcache,
    output wire [2:0] m_axi_arprot,
    output wire [3:0] m_axi_arqos,
    output wire m_axi_arvalid,
    input  wire m_axi_arready,
    input  wire [`AKG_MID_W-1:0] m_axi_rid,
    input  wire [`AKG_BEAT_W-1:0] m_axi_rdata,
    input  wire [1:0] m_axi_rresp,
    input  wire m_axi_rlast,
    input  wire m_axi_rvalid,
    output wire m_axi_rready,
    output wire [`AKG_MID_W-1:0] m_axi_awid,
    output wire [`AKG_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire m_axi_awlock,
    output wire [3:0] m_axi_awcache,
    output wire [2:0] m_axi_awprot,
    output wire [3:0] m_axi_awqos,
    output wire m_axi_awuser,
    output wire m_axi_awvalid,
    input  wire m_axi_awready,
    output wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input  wire m_axi_wready,
    input  wire [`AKG_MID_W-1:0] m_axi_bid,
    input  wire [1:0] m_axi_bresp,
    input  wire m_axi_bvalid,
    output wire m_axi_bready,
    input  wire [11:0] s_apb_paddr,
    input  wire s_apb_psel,
    input  wire s_apb_penable,
    input  wire s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0] s_apb_pstrb,
    input  wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pslverr,
    output wire irq
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam GROUPS = WAYS / 4;
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUFS);

  // Unit interconnect
  wire fe_op_valid;
  wire [`AKG_QID_W-1:0] fe_op_qid;
  wire fe_op_write;
  wire [`AKG_LINE_W-1:0] fe_op_line;
  wire [`AKG_PART_W-1:0] fe_op_part;
  wire [`AKG_PART_W-1:0] fe_op_alloc_part;
  wire fe_op_stash;
  wire [`AKG_SLOT_W-1:0] fe_op_slot;
  wire [1:0] fe_op_half;
  wire [1:0] fe_op_half_full;
  wire [`AKG_QDEPTH-1:0] fe_kill;
  wire tp_op_ready;
  wire tp_cmt_valid;
  wire [`AKG_QID_W-1:0] tp_cmt_qid;
  wire tp_cmt_replay;
  wire tp_cmt_park;
  wire tp_unpark;
  wire init_done;
  wire dt_ret_valid;
  wire dt_ret_write;
  wire [`AKG_SLOT_W-1:0] dt_ret_slot;
  wire [3:0] dt_ret_resp;
  wire [`AKG_LINE_BITS-1:0] dt_ret_data;
  wire dt_wdb_rd_valid;
  wire [`AKG_SLOT_W-1:0] dt_wdb_rd_slot;
  wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data;
  wire [63:0] fe_wdb_rd_strb;
  wire fe_err_valid;
  wire [`AKG_ERR_W-1:0] fe_err_code;
  wire [`AKG_ADDR_W-1:0] fe_err_addr;
  wire tp_rp_rd_valid;
  wire [SET_W-1:0] tp_rp_rd_set;
  wire [GROUPS-1:0] tp_rp_t3_group_mask;
  wire [WAYS-1:0] tp_rp_t3_rsv;
  wire rp_t3_victim_valid;
  wire [WAY_W-1:0] rp_t3_victim_way;
  wire [WAYS-1:0] tp_rp_t3_dirty;
  wire rp_t3_victim_dirty;
  wire rp_t3_err;
  wire tp_rp_upd_valid;
  wire tp_rp_upd_promote;
  wire [WAY_W-1:0] tp_rp_upd_way;
  wire tp_rp_upd_alloc;
  wire rp_init_done;
  wire tp_t1_valid;
  wire [`AKG_LINE_W-1:0] tp_t1_line;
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
  wire ms_fill_valid;
  wire [MSHR_W-1:0] ms_fill_idx;
  wire [`AKG_LINE_W-1:0] ms_fill_line;
  wire [WAY_W-1:0] ms_fill_way;
  wire ms_fill_dirty;
  wire [1:0] ms_fill_resp;
  wire ms_fill_noalloc;
  wire tp_fill_grant;
  wire tp_fill_cmt_valid;
  wire [MSHR_W-1:0] tp_fill_cmt_idx;
  wire ms_cmt_promote;
  wire [2:0] ms_cmt_ntgt;
  wire ms_dt_fill_valid;
  wire [2:0] ms_dt_fill_ntgt;
  wire [3:0] ms_dt_fill_tgt_write;
  wire [4*`AKG_SLOT_W-1:0] ms_dt_fill_tgt_slot;
  wire [1:0] ms_dt_fill_resp;
  wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data;
  wire ms_fetch_valid;
  wire [MSHR_W-1:0] ms_fetch_idx;
  wire ms_fetch_taken;
  wire [`AKG_LINE_W-1:0] ms_fetch_taken_line;
  wire [`AKG_LINE_W-1:0] ms_fetch_kept_line;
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
  wire [`AKG_LINE_W-1:0] tp_wb_alloc_line;
  wire tp_wb_alloc_wthru;
  wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot;
  wire tp_dop_valid;
  wire tp_dop_cmt_valid;
  wire tp_dop_sys;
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
  wire dt_hold_req;
  wire dt_init_done;
  wire dt_wb_valid;
  wire [WBUF_W-1:0] dt_wb_idx;
  wire [`AKG_LINE_BITS-1:0] dt_wb_data;
  wire [63:0] dt_wb_strb;
  wire dt_wb_poison;
  wire [7:0] dt_wb_words;
  wire dt_wb_rd_valid;
  wire [WBUF_W-1:0] dt_wb_rd_idx;
  wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data;
  wire wb_dt_cmp_valid;
  wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot;
  wire [1:0] wb_dt_cmp_resp;
  wire dt_wb_cmp_ready;
  wire tp_init_done;
  wire [PARTS*GROUPS-1:0] rg_gmask;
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
  wire dt_err_valid;
  wire [`AKG_ERR_W-1:0] dt_err_code;
  wire [`AKG_ADDR_W-1:0] dt_err_addr;
  wire dt_wb_drop;
  wire dt_rt_valid;
  wire [SET_W-1:0] dt_rt_set;
  wire [WAY_W-1:0] dt_rt_way;
  wire [`AKG_LINE_W-SET_W-1:0] dt_rt_tag;
  wire dt_rt_any;
  wire dt_rt_room;
  wire tp_rt_ready;
  wire tp_rt_done_valid;
  wire tp_rt_done_retry;
  wire tp_rt_done_wb;
  // Only the commit monitor reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire tp_rt_done_acted;
  wire tp_tag_lost_valid;
  wire [WAY_W-1:0] tp_tag_lost_way;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`AKG_LINE_W-SET_W-1:0] tp_dop_tag;
  wire tp_dop_dirty;
  wire rg_mt_valid;
  wire [1:0] rg_mt_op;
  wire [SET_W-1:0] rg_mt_set;
  wire [WAYS-1:0] rg_mt_ways;
  wire rg_mt_range;
  wire [`AKG_LINE_W-1:0] rg_mt_lo;
  wire [`AKG_LINE_W-1:0] rg_mt_hi;
  wire rg_mt_wb_claim;
  wire tp_mt_ready;
  wire tp_mt_done_valid;
  wire tp_mt_done_acted;
  wire tp_mt_done_wback;
  wire tp_mt_done_more;
  wire tp_mt_done_wait_wb;
  wire [WAY_W-1:0] tp_mt_done_way;
  wire [MSHRS-1:0] tp_mt_done_ms;
  wire [3:0] rg_flt_clear;
  wire rg_flt_ovf_clear;
  wire [3:0] tp_flt_valid;
  wire [4*`AKG_LINE_W-1:0] tp_flt_line;
  wire tp_flt_ovf;
  wire [`AKG_LINE_W-1:0] tp_flt_drop_line;
  wire rg_scrub_enable;
  wire [`AKG_SCRUB_INTERVAL_W-1:0] rg_scrub_interval;

  // Buffer RAM errors
  wire [1:0] fe_wdb_rd_ue;
  wire fe_rdb_err_valid;
  wire [`AKG_ERR_W-1:0] fe_rdb_err_code;
  wire [`AKG_ADDR_W-1:0] fe_rdb_err_addr;
  wire fe_wdb_err_valid;
  wire [`AKG_ERR_W-1:0] fe_wdb_err_code;
  wire [`AKG_ADDR_W-1:0] fe_wdb_err_addr;
  wire [7:0] ms_dt_fill_ue;
  wire ms_dt_fill_nofetch;
  wire ms_err_valid;
  wire [`AKG_ERR_W-1:0] ms_err_code;
  wire [`AKG_ADDR_W-1:0] ms_err_addr;
  wire [1:0] wb_dt_rd_ue;
  wire wb_dt_rd_wait;
  wire [WBUFS-1:0] wb_busy;
  wire [WBUFS-1:0] wb_free_pulse;
  wire wb_fail_valid;
  wire [`AKG_LINE_W-1:0] wb_fail_line;
  wire wb_fill_err_valid;
  wire [`AKG_ERR_W-1:0] wb_fill_err_code;
  wire [`AKG_ADDR_W-1:0] wb_fill_err_addr;
  wire wb_wr_err_valid;
  wire [`AKG_ERR_W-1:0] wb_wr_err_code;
  wire [`AKG_ADDR_W-1:0] wb_wr_err_addr;
  wire wb_ram_err_valid;
  wire [`AKG_ERR_W-1:0] wb_ram_err_code;
  wire [`AKG_ADDR_W-1:0] wb_ram_err_addr;


  // Combine initialization status
  assign init_done = tp_init_done && dt_init_done;

  // Gather error sources of the register block
  localparam ERR_SRCS = 12;
  wire [ERR_SRCS-1:0] err_valid;
  wire [ERR_SRCS*`AKG_ERR_W-1:0] err_code;
  wire [ERR_SRCS*`AKG_ADDR_W-1:0] err_addr;

  assign err_valid = {
    1'b0,
    ms_err_valid,
    wb_ram_err_valid,
    wb_wr_err_valid,
    wb_fill_err_valid,
    dt_err_valid,
    tp_flt_err_valid,
    tp_state_err_valid,
    tp_tag_err_valid,
    fe_wdb_err_valid,
    fe_rdb_err_valid,
    fe_err_valid
  };
  assign err_code = {
    {`AKG_ERR_W{1'b0}},
    ms_err_code,
    wb_ram_err_code,
    wb_wr_err_code,
    wb_fill_err_code,
    dt_err_code,
    tp_flt_err_code,
    tp_state_err_code,
    tp_tag_err_code,
    fe_wdb_err_code,
    fe_rdb_err_code,
    fe_err_code
  };
  assign err_addr = {
    {`AKG_ADDR_W{1'b0}},
    ms_err_addr,
    wb_ram_err_addr,
    wb_wr_err_addr,
    wb_fill_err_addr,
    dt_err_addr,
    tp_flt_err_addr,
    tp_state_err_addr,
    tp_tag_err_addr,
    fe_wdb_err_addr,
    fe_rdb_err_addr,
    fe_err_addr
  };

  // Split bursts and order responses
  akg_front #(
      .PARTS(PARTS)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awuser(s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_aruser(s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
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
      .init_done(init_done),
      .dt_ret_valid(dt_ret_valid),
      .dt_ret_write(dt_ret_write),
      .dt_ret_slot(dt_ret_slot),
      .dt_ret_resp(dt_ret_resp),
      .dt_ret_data(dt_ret_data),
      .dt_wdb_rd_valid(dt_wdb_rd_valid),
      .dt_wdb_rd_slot(dt_wdb_rd_slot),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .fe_err_valid(fe_err_valid),
      .fe_err_code(fe_err_code),
      .fe_err_addr(fe_err_addr),
      .fe_rdb_err_valid(fe_rdb_err_valid),
      .fe_rdb_err_code(fe_rdb_err_code),
      .fe_rdb_err_addr(fe_rdb_err_addr),
      .fe_wdb_err_valid(fe_wdb_err_valid),
      .fe_wdb_err_code(fe_wdb_err_code),
      .fe_wdb_err_addr(fe_wdb_err_addr)
  );

  // Look up tags and commit line ops
  akg_tagpipe #(
      .WAYS(WAYS),
      .SETS(SETS),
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
      .tp_dop_cmt_valid(tp_dop_cmt_valid),
      .tp_dop_sys(tp_dop_sys),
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
      .tp_rt_done_acted(tp_rt_done_acted),
      .tp_rt_done_wb(tp_rt_done_wb),
      .tp_tag_lost_valid(tp_tag_lost_valid),
      .tp_tag_lost_way(tp_tag_lost_way),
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

  // Keep the replacement state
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

  // Track misses and fills
  akg_mshr #(
      .WAYS(WAYS),
      .SETS(SETS),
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
      .ms_dt_fill_valid(ms_dt_fill_valid),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .ms_dt_fill_tgt_slot(ms_dt_fill_tgt_slot),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .ms_dt_fill_ue(ms_dt_fill_ue),
      .ms_dt_fill_nofetch(ms_dt_fill_nofetch),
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
      .ms_err_valid(ms_err_valid),
      .ms_err_code(ms_err_code),
      .ms_err_addr(ms_err_addr)
  );

  // Hold write-backs and drive the manager port
  akg_wbuf #(
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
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
      .dt_wb_data(dt_wb_data),
      .dt_wb_strb(dt_wb_strb),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_words(dt_wb_words),
      .dt_wb_drop(dt_wb_drop),
      .dt_wb_rd_valid(dt_wb_rd_valid),
      .dt_wb_rd_idx(dt_wb_rd_idx),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .wb_dt_rd_wait(wb_dt_rd_wait),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .wb_busy(wb_busy),
      .wb_free_pulse(wb_free_pulse),
      .wb_fail_valid(wb_fail_valid),
      .wb_fail_line(wb_fail_line),
      .wb_fill_err_valid(wb_fill_err_valid),
      .wb_fill_err_code(wb_fill_err_code),
      .wb_fill_err_addr(wb_fill_err_addr),
      .wb_wr_err_valid(wb_wr_err_valid),
      .wb_wr_err_code(wb_wr_err_code),
      .wb_wr_err_addr(wb_wr_err_addr),
      .wb_ram_err_valid(wb_ram_err_valid),
      .wb_ram_err_code(wb_ram_err_code),
      .wb_ram_err_addr(wb_ram_err_addr)
  );

  // Read and write the data array
  akg_data #(
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .dt_ret_valid(dt_ret_valid),
      .dt_ret_write(dt_ret_write),
      .dt_ret_slot(dt_ret_slot),
      .dt_ret_resp(dt_ret_resp),
      .dt_ret_data(dt_ret_data),
      .dt_wdb_rd_valid(dt_wdb_rd_valid),
      .dt_wdb_rd_slot(dt_wdb_rd_slot),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .ms_dt_fill_valid(ms_dt_fill_valid),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .ms_dt_fill_tgt_slot(ms_dt_fill_tgt_slot),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .ms_dt_fill_ue(ms_dt_fill_ue),
      .ms_dt_fill_nofetch(ms_dt_fill_nofetch),
      .tp_dop_valid(tp_dop_valid),
      .tp_dop_cmt_valid(tp_dop_cmt_valid),
      .tp_dop_sys(tp_dop_sys),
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
      .dt_init_done(dt_init_done),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_data(dt_wb_data),
      .dt_wb_strb(dt_wb_strb),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_drop(dt_wb_drop),
      .dt_wb_words(dt_wb_words),
      .dt_wb_rd_valid(dt_wb_rd_valid),
      .dt_wb_rd_idx(dt_wb_rd_idx),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .wb_dt_rd_wait(wb_dt_rd_wait),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .dt_err_valid(dt_err_valid),
      .dt_err_code(dt_err_code),
      .dt_err_addr(dt_err_addr),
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
      .rg_scrub_enable(rg_scrub_enable),
      .rg_scrub_interval(rg_scrub_interval)
  );

  // Serve the registers and maintenance
  akg_regs #(
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS),
      .ERR_SRCS(ERR_SRCS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .init_done(init_done),
      .rg_gmask(rg_gmask),
      .err_valid(err_valid),
      .err_code(err_code),
      .err_addr(err_addr),
      .tp_evt_valid(tp_evt_valid),
      .tp_evt_part(tp_evt_part),
      .tp_evt_hit(tp_evt_hit),
      .tp_evt_evict(tp_evt_evict),
      .tp_evt_wback(tp_evt_wback),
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
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .wb_busy(wb_busy),
      .wb_free_pulse(wb_free_pulse),
      .wb_fail_valid(wb_fail_valid),
      .tp_flt_valid(tp_flt_valid),
      .tp_flt_line(tp_flt_line),
      .tp_flt_ovf(tp_flt_ovf),
      .tp_flt_drop_line(tp_flt_drop_line),
      .rg_flt_clear(rg_flt_clear),
      .rg_flt_ovf_clear(rg_flt_ovf_clear),
      .rg_scrub_enable(rg_scrub_enable),
      .rg_scrub_interval(rg_scrub_interval)
  );


endmodule
