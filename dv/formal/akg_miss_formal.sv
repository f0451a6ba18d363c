// Miss path proof harness
`include "akg_defs.vh"

module akg_miss_formal #(
    parameter WAYS  = 8,
    parameter SETS  = 4,
    parameter MSHRS = 4,
    parameter WBUFS = 2
) (
    input wire clk,
    input wire t0_fill,
    input wire t0_front,
    input wire [`AKG_LINE_W-1:0] t0_line,
    input wire t0_write,
    input wire [2:0] t4_kind,
    input wire [$clog2(WAYS)-1:0] t4_way,
    input wire t4_evict,
    input wire [`AKG_LINE_W-$clog2(SETS)-1:0] t4_evict_tag,
    input wire t4_full_line,
    input wire [`AKG_SLOT_W-1:0] t4_slot,
    input wire m_axi_arready,
    input wire [`AKG_MID_W-1:0] m_axi_rid,
    input wire [`AKG_BEAT_W-1:0] m_axi_rdata,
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
    input wire dt_wb_cmp_ready
);

  localparam LINE_W = `AKG_LINE_W;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam MSHR_W = $clog2(MSHRS);
  localparam WBUF_W = $clog2(WBUFS);
  localparam TAG_W = LINE_W - SET_W;

  // Outcomes of a front op at T4
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_ALLOC = 3'd1;
  localparam [2:0] KIND_NOALLOC = 3'd2;
  localparam [2:0] KIND_MERGE = 3'd3;
  localparam [2:0] KIND_WTHRU = 3'd4;

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // Start the MSHR unit's own reset copy low with the port
  always @* if (init_reg) assume (!u_mshr.reset_n_reg);

  // Unit ports
  wire ms_t2_hit;
  wire [MSHR_W-1:0] ms_t2_idx;
  wire ms_t2_closed;
  wire ms_t2_full;
  wire ms_t2_has_read;
  wire ms_t2_noalloc;
  wire [WAYS-1:0] ms_t2_rsv;
  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire ms_fill_valid;
  wire [MSHR_W-1:0] ms_fill_idx;
  wire [LINE_W-1:0] ms_fill_line;
  wire ms_fetch_valid;
  wire [MSHR_W-1:0] ms_fetch_idx;
  wire ms_fetch_taken;
  wire [LINE_W-1:0] ms_fetch_taken_line;
  wire [LINE_W-1:0] ms_fetch_kept_line;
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
  wire [`AKG_MID_W-1:0] m_axi_arid;
  wire m_axi_arvalid;
  wire [`AKG_MID_W-1:0] m_axi_awid;
  wire m_axi_awvalid;
  wire m_axi_wlast;
  wire m_axi_wvalid;

  wire tp_t1_valid;
  wire [LINE_W-1:0] tp_t1_line;
  wire tp_fill_grant;
  wire tp_fill_cmt_valid;
  wire [MSHR_W-1:0] tp_fill_cmt_idx;
  wire tp_ms_alloc_valid;
  wire tp_ms_alloc_noalloc;
  wire tp_ms_merge_valid;
  wire tp_wb_alloc_valid;
  wire tp_wb_alloc_wthru;
  wire [LINE_W-1:0] tp_wb_alloc_line;

  // Tag pipe stages, one op per stage
  reg s1_front_reg;
  reg s1_fill_reg;
  reg [LINE_W-1:0] s1_line_reg;
  reg s1_write_reg;
  reg [MSHR_W-1:0] s1_fill_idx_reg;
  reg s2_front_reg;
  reg s2_fill_reg;
  reg [LINE_W-1:0] s2_line_reg;
  reg s2_write_reg;
  reg [MSHR_W-1:0] s2_fill_idx_reg;
  reg s3_front_reg;
  reg s3_fill_reg;
  reg [LINE_W-1:0] s3_line_reg;
  reg s3_write_reg;
  reg [MSHR_W-1:0] s3_fill_idx_reg;
  reg s4_front_reg;
  reg s4_fill_reg;
  reg [LINE_W-1:0] s4_line_reg;
  reg s4_write_reg;
  reg [MSHR_W-1:0] s4_fill_idx_reg;

  // Lookup results carried from T2
  reg s3_ms_hit_reg;
  reg [MSHR_W-1:0] s3_ms_idx_reg;
  reg s3_ms_refuse_reg;
  reg [WAYS-1:0] s3_ms_rsv_reg;
  reg s3_wb_hit_reg;
  reg s4_ms_hit_reg;
  reg [MSHR_W-1:0] s4_ms_idx_reg;
  reg s4_ms_refuse_reg;
  reg [WAYS-1:0] s4_ms_rsv_reg;
  reg s4_wb_hit_reg;

  // Fills granted while the op was at T1 to T3
  reg s2_fill_meet_reg;
  reg s3_fill_meet_reg;
  reg s4_fill_meet_reg;

  wire grant_fill = t0_fill && ms_fill_valid;
  wire grant_front = t0_front && !grant_fill;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_front_reg <= 1'b0;
      s1_fill_reg <= 1'b0;
      s2_front_reg <= 1'b0;
      s2_fill_reg <= 1'b0;
      s3_front_reg <= 1'b0;
      s3_fill_reg <= 1'b0;
      s4_front_reg <= 1'b0;
      s4_fill_reg <= 1'b0;
    end else begin
      s1_front_reg <= grant_front;
      s1_fill_reg <= grant_fill;
      s2_front_reg <= s1_front_reg;
      s2_fill_reg <= s1_fill_reg;
      s3_front_reg <= s2_front_reg;
      s3_fill_reg <= s2_fill_reg;
      s4_front_reg <= s3_front_reg;
      s4_fill_reg <= s3_fill_reg;
    end
  end

  always @(posedge clk) begin
    s1_line_reg <= grant_fill ? ms_fill_line : t0_line;
    s1_write_reg <= t0_write;
    s1_fill_idx_reg <= ms_fill_idx;
    s2_line_reg <= s1_line_reg;
    s2_write_reg <= s1_write_reg;
    s2_fill_idx_reg <= s1_fill_idx_reg;
    s3_line_reg <= s2_line_reg;
    s3_write_reg <= s2_write_reg;
    s3_fill_idx_reg <= s2_fill_idx_reg;
    s4_line_reg <= s3_line_reg;
    s4_write_reg <= s3_write_reg;
    s4_fill_idx_reg <= s3_fill_idx_reg;
    s3_ms_hit_reg <= ms_t2_hit;
    s3_ms_idx_reg <= ms_t2_idx;
    s3_ms_refuse_reg <= ms_t2_closed || ms_t2_full ||
        (s2_write_reg && (ms_t2_has_read || ms_t2_noalloc));
    s3_ms_rsv_reg <= ms_t2_rsv;
    s3_wb_hit_reg <= wb_t2_hit;
    s4_ms_hit_reg <= s3_ms_hit_reg;
    s4_ms_idx_reg <= s3_ms_idx_reg;
    s4_ms_refuse_reg <= s3_ms_refuse_reg;
    s4_ms_rsv_reg <= s3_ms_rsv_reg;
    s4_wb_hit_reg <= s3_wb_hit_reg;
    s2_fill_meet_reg <= grant_fill && s1_front_reg && ms_fill_line == s1_line_reg;
    s3_fill_meet_reg <= s2_fill_meet_reg || (grant_fill && s2_front_reg && ms_fill_line == s2_line_reg);
    s4_fill_meet_reg <= s3_fill_meet_reg || (grant_fill && s3_front_reg && ms_fill_line == s3_line_reg);
  end

  assign tp_t1_valid = s1_front_reg;
  assign tp_t1_line = s1_line_reg;
  assign tp_fill_grant = grant_fill;
  assign tp_fill_cmt_valid = s4_fill_reg;
  assign tp_fill_cmt_idx = s4_fill_idx_reg;

  // Outcome at T4
  wire [SET_W-1:0] s4_set = s4_line_reg[SET_W-1:0];
  wire cmt_alloc = s4_front_reg && t4_kind == KIND_ALLOC;
  wire cmt_noalloc = s4_front_reg && t4_kind == KIND_NOALLOC;
  wire cmt_merge = s4_front_reg && t4_kind == KIND_MERGE;
  wire cmt_wthru = s4_front_reg && t4_kind == KIND_WTHRU;
  wire cmt_evict = cmt_alloc && t4_evict;
  wire cmt_line = cmt_alloc || cmt_noalloc || cmt_merge || cmt_wthru;
  wire [LINE_W-1:0] evict_line = {t4_evict_tag, s4_set};

  wire alloc_fetch = !(s4_write_reg && t4_full_line);

  assign tp_ms_alloc_valid = cmt_alloc || cmt_noalloc;
  assign tp_ms_alloc_noalloc = cmt_noalloc;
  assign tp_ms_merge_valid = cmt_merge;
  assign tp_wb_alloc_valid = cmt_evict || cmt_wthru;
  assign tp_wb_alloc_wthru = cmt_wthru;
  assign tp_wb_alloc_line = cmt_wthru ? s4_line_reg : evict_line;

  // Commits of the three previous cycles
  reg [2:0] rec_line_valid_reg;
  reg [LINE_W-1:0] rec_line_reg[0:2];
  reg [2:0] rec_rsv_valid_reg;
  reg [SET_W-1:0] rec_set_reg[0:2];
  reg [WAY_W-1:0] rec_way_reg[0:2];
  reg [2:0] rec_evict_valid_reg;
  reg [LINE_W-1:0] rec_evict_line_reg[0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_line_valid_reg <= 3'b000;
      rec_rsv_valid_reg <= 3'b000;
      rec_evict_valid_reg <= 3'b000;
    end else begin
      rec_line_valid_reg <= {rec_line_valid_reg[1:0], cmt_line};
      rec_rsv_valid_reg <= {rec_rsv_valid_reg[1:0], cmt_alloc};
      rec_evict_valid_reg <= {rec_evict_valid_reg[1:0], cmt_evict};
    end
  end

  always @(posedge clk) begin
    rec_line_reg[0] <= s4_line_reg;
    rec_line_reg[1] <= rec_line_reg[0];
    rec_line_reg[2] <= rec_line_reg[1];
    rec_set_reg[0] <= s4_set;
    rec_set_reg[1] <= rec_set_reg[0];
    rec_set_reg[2] <= rec_set_reg[1];
    rec_way_reg[0] <= t4_way;
    rec_way_reg[1] <= rec_way_reg[0];
    rec_way_reg[2] <= rec_way_reg[1];
    rec_evict_line_reg[0] <= evict_line;
    rec_evict_line_reg[1] <= rec_evict_line_reg[0];
    rec_evict_line_reg[2] <= rec_evict_line_reg[1];
  end

  reg line_hazard;
  reg victim_hazard;
  reg way_taken;
  integer h;

  always @* begin
    line_hazard = 1'b0;
    victim_hazard = 1'b0;
    way_taken = 1'b0;
    for (h = 0; h < 3; h = h + 1) begin
      if (rec_line_valid_reg[h] && rec_line_reg[h] == s4_line_reg) line_hazard = 1'b1;
      if (rec_evict_valid_reg[h] && rec_evict_line_reg[h] == s4_line_reg) victim_hazard = 1'b1;
      if (rec_rsv_valid_reg[h] && rec_set_reg[h] == s4_set && rec_way_reg[h] == t4_way)
        way_taken = 1'b1;
    end
  end

  // Lines held by the two units
  reg evict_held;
  integer e;

  always @* begin
    evict_held = 1'b0;
    for (e = 0; e < MSHRS; e = e + 1)
      if (u_mshr.valid_reg[e] && u_mshr.line_reg[e] == evict_line) evict_held = 1'b1;
    for (e = 0; e < WBUFS; e = e + 1)
      if (u_wbuf.valid_reg[e] && u_wbuf.line_reg[e] == evict_line) evict_held = 1'b1;
  end

  // Ways still reserved by an active entry
  reg way_held;

  always @* begin
    way_held = 1'b0;
    for (e = 0; e < MSHRS; e = e + 1)
      if (u_mshr.valid_reg[e] && !u_mshr.noalloc_reg[e] &&
          u_mshr.line_reg[e][SET_W-1:0] == s4_set && u_mshr.way_reg[e] == t4_way)
        way_held = 1'b1;
  end

  // Tag pipe rules
  always @* begin
    if (rst_n) begin
      assume (t4_kind <= KIND_WTHRU);
      if (cmt_line) assume (!line_hazard && !s4_fill_meet_reg);
      if (cmt_alloc || cmt_noalloc || cmt_wthru)
        assume (!s4_ms_hit_reg && !s4_wb_hit_reg && !victim_hazard);
      if (cmt_alloc || cmt_noalloc) assume (ms_free_valid);
      if (cmt_alloc) assume (!way_held && !way_taken);
      if (cmt_noalloc) assume (!s4_write_reg);
      if (cmt_wthru) assume (s4_write_reg);
      if (cmt_merge) assume (s4_ms_hit_reg && !s4_ms_refuse_reg && !s4_wb_hit_reg);
      if (tp_wb_alloc_valid) assume (wb_free_valid);
      if (cmt_evict) assume (evict_line != s4_line_reg && !evict_held);
    end
  end

  // Memory answers only what was asked
  reg [1:0] beats_left_reg[0:MSHRS-1];
  reg [WBUFS-1:0] aw_open_reg;
  reg [WBUFS-1:0] w_done_reg;
  reg [WBUF_W-1:0] aw_order_reg[0:WBUFS-1];
  reg [WBUF_W:0] aw_count_reg;
  reg w_second_reg;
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

  // Units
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
      .tp_ms_alloc_idx(ms_free_idx),
      .tp_ms_alloc_line(s4_line_reg),
      .tp_ms_alloc_way(t4_way),
      .tp_ms_alloc_noalloc(tp_ms_alloc_noalloc),
      .tp_ms_alloc_fetch(alloc_fetch),
      .tp_ms_alloc_write(s4_write_reg),
      .tp_ms_alloc_slot(t4_slot),
      .tp_ms_merge_valid(tp_ms_merge_valid),
      .tp_ms_merge_idx(s4_ms_idx_reg),
      .tp_ms_merge_write(s4_write_reg),
      .tp_ms_merge_slot(t4_slot),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_idx(ms_fill_idx),
      .ms_fill_line(ms_fill_line),
      .ms_fill_way(),
      .ms_fill_dirty(),
      .ms_fill_resp(),
      .ms_fill_noalloc(),
      .tp_fill_grant(tp_fill_grant),
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .ms_cmt_promote(),
      .ms_cmt_ntgt(),
      .ms_dt_fill_valid(),
      .ms_dt_fill_ntgt(),
      .ms_dt_fill_tgt_write(),
      .ms_dt_fill_tgt_slot(),
      .ms_dt_fill_resp(),
      .ms_dt_fill_data(),
      .ms_dt_fill_ue(),
      .ms_err_valid(),
      .ms_err_code(),
      .ms_err_addr(),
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
      .wb_ms_r_resp(wb_ms_r_resp)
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
      .m_axi_rdata(m_axi_rdata),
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
      .tp_wb_alloc_idx(wb_free_idx),
      .tp_wb_alloc_line(tp_wb_alloc_line),
      .tp_wb_alloc_wthru(tp_wb_alloc_wthru),
      .tp_wb_alloc_slot(t4_slot),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_data({`AKG_LINE_BITS{1'b0}}),
      .dt_wb_strb({64{1'b1}}),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_words(dt_wb_words),
      .dt_wb_rd_valid(dt_wb_rd_valid),
      .dt_wb_rd_idx(dt_wb_rd_idx),
      .wb_dt_rd_data(),
      .wb_dt_cmp_valid(),
      .wb_dt_cmp_slot(),
      .wb_dt_cmp_resp(),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .dt_wb_drop(1'b0),
      .wb_dt_rd_ue(),
      .wb_dt_rd_wait(),
      .wb_busy(),
      .wb_free_pulse(),
      .wb_fail_valid(),
      .wb_fail_line(),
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

  // Keep the MSHR unit's own fill pipe equal to the tag pipe's
  always @* begin
    if (rst_n) begin
      if (s1_fill_reg) assert (u_mshr.grant1_idx_reg == s1_fill_idx_reg);
      if (s2_fill_reg) assert (u_mshr.grant2_idx_reg == s2_fill_idx_reg);
      if (s3_fill_reg) assert (u_mshr.grant3_idx_reg == s3_fill_idx_reg);
      if (s4_fill_reg) assert (u_mshr.cmt_idx_reg == s4_fill_idx_reg);
    end
  end

  // One holder per line, one MSHR per reserved way
  integer a;
  integer b;

  always @* begin
    if (rst_n) begin
      for (a = 0; a < MSHRS; a = a + 1)
        for (b = a + 1; b < MSHRS; b = b + 1) begin
          if (u_mshr.valid_reg[a] && u_mshr.valid_reg[b])
            assert (u_mshr.line_reg[a] != u_mshr.line_reg[b]);
          if (u_mshr.valid_reg[a] && u_mshr.valid_reg[b] && !u_mshr.noalloc_reg[a] &&
              !u_mshr.noalloc_reg[b] &&
              u_mshr.line_reg[a][SET_W-1:0] == u_mshr.line_reg[b][SET_W-1:0])
            assert (u_mshr.way_reg[a] != u_mshr.way_reg[b]);
        end
      for (a = 0; a < WBUFS; a = a + 1)
        for (b = a + 1; b < WBUFS; b = b + 1)
          if (u_wbuf.valid_reg[a] && u_wbuf.valid_reg[b])
            assert (u_wbuf.line_reg[a] != u_wbuf.line_reg[b]);
      for (a = 0; a < MSHRS; a = a + 1)
        for (b = 0; b < WBUFS; b = b + 1)
          if (u_mshr.valid_reg[a] && u_wbuf.valid_reg[b])
            assert (u_mshr.line_reg[a] != u_wbuf.line_reg[b]);
      if (tp_ms_alloc_valid)
        for (b = 0; b < WBUFS; b = b + 1)
          if (u_wbuf.valid_reg[b]) assert (u_wbuf.line_reg[b] != s4_line_reg);
      if (tp_ms_alloc_valid) assert (!u_mshr.valid_reg[ms_free_idx]);
      if (tp_wb_alloc_valid) assert (!u_wbuf.valid_reg[wb_free_idx]);
    end
  end

endmodule
