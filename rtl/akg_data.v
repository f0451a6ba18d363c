// Data array
`include "akg_defs.vh"

module akg_data #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS),
    parameter TAG_W  = 34 - SET_W
) (
    input wire clk,
    input wire rst_n,
    output wire dt_ret_valid,
    output wire dt_ret_write,
    output wire [`AKG_SLOT_W-1:0] dt_ret_slot,
    output wire [3:0] dt_ret_resp,
    output wire [`AKG_LINE_BITS-1:0] dt_ret_data,
    output wire dt_wdb_rd_valid,
    output wire [`AKG_SLOT_W-1:0] dt_wdb_rd_slot,
    input wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data,
    input wire [63:0] fe_wdb_rd_strb,
    input wire [1:0] fe_wdb_rd_ue,
    input wire ms_dt_fill_valid,
    input wire [2:0] ms_dt_fill_ntgt,
    input wire [3:0] ms_dt_fill_tgt_write,
    input wire [4*`AKG_SLOT_W-1:0] ms_dt_fill_tgt_slot,
    input wire [1:0] ms_dt_fill_resp,
    input wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data,
    input wire [7:0] ms_dt_fill_ue,
    input wire ms_dt_fill_nofetch,
    input wire tp_dop_valid,
    input wire tp_dop_cmt_valid,
    input wire tp_dop_sys,
    input wire [`AKG_DOP_W-1:0] tp_dop_kind,
    input wire [SET_W-1:0] tp_dop_set,
    input wire [WAY_W-1:0] tp_dop_way,
    input wire [`AKG_SLOT_W-1:0] tp_dop_slot,
    input wire tp_dop_write,
    input wire [1:0] tp_dop_half,
    input wire [1:0] tp_dop_half_full,
    input wire [1:0] tp_dop_resp,
    // The fill descriptor is matched by its fixed delay, so the entry number is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [MSHR_W-1:0] tp_dop_mshr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WBUF_W-1:0] tp_dop_wbuf,
    input wire tp_dop_noalloc,
    input wire [TAG_W-1:0] tp_dop_tag,
    input wire tp_dop_dirty,
    output wire dt_hold_req,
    output wire dt_init_done,
    output wire dt_wb_valid,
    output wire [WBUF_W-1:0] dt_wb_idx,
    output wire [`AKG_LINE_BITS-1:0] dt_wb_data,
    output wire [63:0] dt_wb_strb,
    output wire dt_wb_poison,
    output wire dt_wb_drop,
    output wire [7:0] dt_wb_words,
    output wire dt_wb_rd_valid,
    output wire [WBUF_W-1:0] dt_wb_rd_idx,
    input wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data,
    input wire [1:0] wb_dt_rd_ue,
    input wire wb_dt_rd_wait,
    input wire wb_dt_cmp_valid,
    input wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input wire [1:0] wb_dt_cmp_resp,
    output wire dt_wb_cmp_ready,
    output wire dt_err_valid,
    output wire [`AKG_ERR_W-1:0] dt_err_code,
    output wire [`AKG_ADDR_W-1:0] dt_err_addr,
    output wire dt_rt_valid,
    output wire [SET_W-1:0] dt_rt_set,
    output wire [WAY_W-1:0] dt_rt_way,
    output wire [TAG_W-1:0] dt_rt_tag,
    output wire dt_rt_any,
    output wire dt_rt_room,
    input wire tp_rt_ready,
    input wire tp_rt_done_valid,
    input wire tp_rt_done_retry,
    input wire tp_rt_done_wb,
    input wire rg_scrub_enable,
    input wire [`AKG_SCRUB_INTERVAL_W-1:0] rg_scrub_interval
);

  localparam ROWS = SETS * WAYS;
  localparam ROW_W = SET_W + WAY_W;
  localparam ROW_BITS = 288;
  localparam WQ_DEPTH = 16;
  localparam WQ_W = 4;
  localparam WQ_THROTTLE = 8;
  localparam FILL_DEPTH = 8;
  localparam FILL_W = 3;
  localparam FILL_THROTTLE = 3;
  localparam RT_DEPTH = 16;
  localparam RT_THROTTLE = 4;
  localparam CREDIT_W = 4;

  // Walk the rows after reset
  // The bank write data takes its own copy of the done flag, so that the 576 data gates do not
  // load the flag that starts the D0 decode.
  reg [ROW_W-1:0] init_row_reg;
  reg init_done_reg;
  reg init_done_wdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_row_reg  <= {ROW_W{1'b0}};
      init_done_reg <= 1'b0;
      init_done_wdata_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (init_row_reg == ROWS[ROW_W-1:0] - 1'b1) begin
        init_done_reg <= 1'b1;
        init_done_wdata_reg <= 1'b1;
      end
    end
  end

  assign dt_init_done = init_done_reg;

  // Work queue wires
  wire wq_push_valid;
  wire wq_push_op;
  wire wq_push_defer;
  wire wq_push_rewrite;
  wire [ROW_W-1:0] wq_push_row;
  wire [1:0] wq_push_halves;
  wire [WQ_W-1:0] wq_tail_idx;
  wire [WQ_W:0] wq_count;
  wire wq_query_write_hit;
  wire wq_check_hit;
  wire [WQ_DEPTH-1:0] wq_line_slots;
  wire [ROW_W-1:0] rt_row;
  wire wq_upd_valid;
  wire wq_head_valid;
  wire wq_head_defer;
  wire wq_head_ready;
  wire [WQ_W-1:0] wq_head_idx;
  wire [ROW_W-1:0] wq_head_row;
  wire [1:0] wq_head_halves;
  wire [575:0] wq_head_data;
  wire [`AKG_DOP_W-1:0] wq_head_kind;
  wire [`AKG_SLOT_W-1:0] wq_head_slot;
  wire [1:0] wq_head_half;
  wire [1:0] wq_head_half_full;
  wire [WBUF_W-1:0] wq_head_wbuf;
  wire [TAG_W-1:0] wq_head_tag;
  wire wq_head_dirty;

  // Fill unit wires
  wire fill_wdb_req;
  wire [`AKG_SLOT_W-1:0] fill_wdb_slot;
  wire fill_done_valid;
  wire [WQ_W-1:0] fill_done_idx;
  wire [575:0] fill_done_data;
  wire fill_ret_req;
  wire fill_ret_write;
  wire [`AKG_SLOT_W-1:0] fill_ret_slot;
  wire [3:0] fill_ret_resp;
  wire [`AKG_LINE_BITS-1:0] fill_ret_data;
  wire [FILL_W:0] fill_count;
  wire fill_rt_req;
  wire [ROW_W-1:0] fill_rt_row;
  wire [TAG_W-1:0] fill_rt_tag;
  wire [7:0] fill_rt_words;
  wire [FILL_W-1:0] fill_rt_entry;
  wire fill_rt_grant;
  wire [ROW_W-1:0] fill_find_row;
  wire [TAG_W-1:0] fill_find_tag;
  wire fill_find_hit;
  wire [FILL_W-1:0] fill_find_entry;
  wire fill_settle;
  wire fill_credit_free;
  wire [FILL_W-1:0] fill_settle_entry;

  // Decode the op at D0
  // A system op at T4 decides its write-back late, so the D0 cycle of every system op counts as
  // used for the banks, reissues, the scrubber and the bubble credit, and the decisions that no
  // EVICT reaches take the valid of fills and front commits alone.
  wire ext_valid;
  wire ext_cmt_valid;
  wire d0_busy;
  wire [ROW_W-1:0] ext_row;
  wire ext_read;
  wire ext_write;
  wire ext_evict;
  wire ext_fill;
  wire [1:0] ext_rmw;
  wire ext_reads_row;
  wire ext_defer;
  wire ext_land;
  wire [1:0] ext_banks;

  assign ext_valid = tp_dop_valid && init_done_reg;
  assign ext_cmt_valid = tp_dop_cmt_valid && init_done_reg;
  assign d0_busy = tp_dop_cmt_valid || tp_dop_sys;
  assign ext_row = {tp_dop_set, tp_dop_way};
  assign ext_read = (tp_dop_kind == `AKG_DOP_READ);
  assign ext_write = (tp_dop_kind == `AKG_DOP_WRITE);
  assign ext_evict = (tp_dop_kind == `AKG_DOP_EVICT);
  assign ext_fill = (tp_dop_kind == `AKG_DOP_FILL);
  assign ext_rmw = tp_dop_half & ~tp_dop_half_full;
  assign ext_reads_row = ext_read || ext_evict || (ext_write && (ext_rmw != 2'b00));
  assign ext_banks = (ext_read || ext_evict) ? 2'b11 : (ext_write ? ext_rmw : 2'b00);

  // Defer a row read that would miss an older pending write. The bank read is still made, so the
  // queue match stays off the RAM enable path.
  assign ext_defer = ext_valid && ext_reads_row && wq_query_write_hit;
  assign ext_land = ext_cmt_valid && !(ext_reads_row && wq_query_write_hit) && (ext_write ||
      (ext_fill && (tp_dop_resp == `AKG_RESP_OKAY) && !tp_dop_noalloc));

  // Reissue a deferred op
  wire reissue;
  wire head_write;
  wire [1:0] head_rmw;
  wire [1:0] head_banks;
  wire [1:0] reissue_banks;

  assign reissue = init_done_reg && !d0_busy && wq_head_valid && wq_head_defer;
  assign head_write = (wq_head_kind == `AKG_DOP_WRITE);
  assign head_rmw = wq_head_half & ~wq_head_half_full;
  assign head_banks = head_write ? head_rmw : 2'b11;
  assign reissue_banks = (wq_head_valid && wq_head_defer) ? head_banks : 2'b00;

  // Select the issued op
  wire iss_valid;
  wire [`AKG_DOP_W-1:0] iss_kind;
  wire [ROW_W-1:0] iss_row;
  wire [`AKG_SLOT_W-1:0] iss_slot;
  wire [1:0] iss_banks;
  wire [WBUF_W-1:0] iss_wbuf;
  wire [WQ_W-1:0] iss_land_idx;
  wire [TAG_W-1:0] iss_tag;
  wire iss_clean;

  assign iss_valid = (ext_valid && !ext_defer && (tp_dop_kind != `AKG_DOP_RETIRE)) || reissue;
  assign iss_kind = reissue ? wq_head_kind : tp_dop_kind;
  assign iss_row = reissue ? wq_head_row : ext_row;
  assign iss_slot = reissue ? wq_head_slot : tp_dop_slot;
  assign iss_banks = reissue ? head_banks : ext_banks;
  assign iss_wbuf = reissue ? wq_head_wbuf : tp_dop_wbuf;
  assign iss_land_idx = reissue ? wq_head_idx : wq_tail_idx;
  assign iss_tag = reissue ? wq_head_tag : tp_dop_tag;
  assign iss_clean = reissue ? !wq_head_dirty : !tp_dop_dirty;

  // Run the patrol scrubber
  wire land_go;
  wire scrub_idle;
  wire scrub_sel;
  wire scrub_go;
  wire [ROW_W-1:0] scrub_row;
  wire scrub_written;
  wire scrub_room;

  assign scrub_idle = !wq_head_ready && !(wq_head_valid && wq_head_defer);

  akg_data_scrub #(
      .ROW_W(ROW_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done_reg && scrub_room),
      .ctrl_enable(rg_scrub_enable),
      .ctrl_interval(rg_scrub_interval),
      .idle(scrub_idle),
      .op_valid(d0_busy),
      .sel(scrub_sel),
      .go(scrub_go),
      .row(scrub_row),
      .land_valid(land_go),
      .land_row(wq_head_row),
      .written(scrub_written)
  );

  // Drive the bank ports
  // A bank is enabled for a ready head even when its land waits on the other bank, which keeps
  // the land decision off the macro enables. The idle row (head or scrubber) is chosen from
  // registers, and only a new op overrides it.
  wire [1:0] d0_banks;
  wire [ROW_W-1:0] idle_row;
  wire [1:0] bank_en;
  wire [1:0] bank_we;
  wire [ROW_W-1:0] bank_addr[0:1];
  wire [ROW_BITS-1:0] bank_wdata[0:1];
  wire [ROW_BITS-1:0] bank_rdata[0:1];

  assign d0_banks = !init_done_reg ? 2'b00 :
      (tp_dop_sys ? 2'b11 : (tp_dop_cmt_valid ? ext_banks : reissue_banks));
  assign land_go  = init_done_reg && wq_head_ready && ((wq_head_halves & d0_banks) == 2'b00);
  assign idle_row = scrub_sel ? scrub_row : wq_head_row;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      assign bank_en[g] = !init_done_reg || d0_banks[g] || (wq_head_ready && wq_head_halves[g]) ||
          scrub_go;
      assign bank_we[g] = !init_done_reg || (land_go && wq_head_halves[g]);
      assign bank_addr[g] = !init_done_reg ? init_row_reg :
          ((tp_dop_sys || (tp_dop_cmt_valid && ext_banks[g])) ? ext_row : idle_row);
      assign bank_wdata[g] = init_done_wdata_reg ? wq_head_data[g*ROW_BITS+:ROW_BITS] :
          {ROW_BITS{1'b0}};
    end
  endgenerate

  akg_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_bank0 (
      .clk  (clk),
      .en   (bank_en[0]),
      .we   (bank_we[0]),
      .addr (bank_addr[0]),
      .wdata(bank_wdata[0]),
      .rdata(bank_rdata[0])
  );

  akg_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_bank1 (
      .clk  (clk),
      .en   (bank_en[1]),
      .we   (bank_we[1]),
      .addr (bank_addr[1]),
      .wdata(bank_wdata[1]),
      .rdata(bank_rdata[1])
  );

  // Read the write data and write-back buffers
  wire d0_wdb;

  assign d0_wdb = (ext_cmt_valid && (ext_write || (tp_dop_kind == `AKG_DOP_WTHRU))) ||
      (reissue && head_write);
  assign dt_wdb_rd_valid = d0_wdb || fill_wdb_req;
  assign dt_wdb_rd_slot = d0_wdb ? iss_slot : fill_wdb_slot;
  assign dt_wb_rd_valid = ext_cmt_valid && (tp_dop_kind == `AKG_DOP_FWD);
  assign dt_wb_rd_idx = tp_dop_wbuf;

  // Stage ops through D1 to D3
  wire d1_fill;
  wire d2_fill;
  wire d2_land;
  wire [WQ_W-1:0] d2_land_idx;
  wire [ROW_W-1:0] d2_row;
  wire [TAG_W-1:0] d2_tag;
  wire fill_cap;
  wire fill_bypass;
  wire grant_fill;
  wire [7:0] fill_ue;
  wire merge_valid;
  wire merge_rewrite;
  wire merge_cancel;
  wire merge_scrub;
  wire [WQ_W-1:0] merge_idx;
  wire [ROW_W-1:0] merge_row;
  wire [TAG_W-1:0] merge_tag;
  wire [1:0] merge_halves;
  wire [575:0] merge_row_code;
  wire apply_valid;
  wire [7:0] apply_words;
  wire rt_throttle;

  // Treat every word of a line filled without a fetch as bad
  // The line buffer holds no data for it, so only the words that merged writes cover are kept.
  assign fill_ue = ms_dt_fill_ue | {8{ms_dt_fill_nofetch}};

  // Run D1 to D3
  akg_data_stage #(
      .SET_W      (SET_W),
      .WAY_W      (WAY_W),
      .WBUF_W     (WBUF_W),
      .TAG_W      (TAG_W),
      .WQ_W       (WQ_W),
      .WQ_DEPTH   (WQ_DEPTH),
      .FILL_W     (FILL_W),
      .RT_DEPTH   (RT_DEPTH),
      .RT_THROTTLE(RT_THROTTLE),
      .ROW_W      (ROW_W),
      .ROW_BITS   (ROW_BITS)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .iss_valid(iss_valid),
      .iss_kind(iss_kind),
      .iss_row(iss_row),
      .iss_slot(iss_slot),
      .iss_banks(iss_banks),
      .iss_wbuf(iss_wbuf),
      .iss_land_idx(iss_land_idx),
      .iss_tag(iss_tag),
      .iss_clean(iss_clean),
      .reissue(reissue),
      .ext_land(ext_land),
      .scrub_go(scrub_go),
      .scrub_row(scrub_row),
      .scrub_written(scrub_written),
      .tp_dop_write(tp_dop_write),
      .tp_dop_resp(tp_dop_resp),
      .tp_dop_tag(tp_dop_tag),
      .bank_rdata0(bank_rdata[0]),
      .bank_rdata1(bank_rdata[1]),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .ms_dt_fill_valid(ms_dt_fill_valid),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .fill_first_slot(ms_dt_fill_tgt_slot[`AKG_SLOT_W-1:0]),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .fill_ue(fill_ue),
      .fill_ret_req(fill_ret_req),
      .fill_ret_write(fill_ret_write),
      .fill_ret_slot(fill_ret_slot),
      .fill_ret_resp(fill_ret_resp),
      .fill_ret_data(fill_ret_data),
      .fill_rt_req(fill_rt_req),
      .fill_rt_row(fill_rt_row),
      .fill_rt_tag(fill_rt_tag),
      .fill_rt_words(fill_rt_words),
      .fill_rt_entry(fill_rt_entry),
      .fill_find_hit(fill_find_hit),
      .fill_find_entry(fill_find_entry),
      .fill_settle(fill_settle),
      .fill_settle_entry(fill_settle_entry),
      .ext_valid(ext_cmt_valid),
      .ext_fill(ext_fill),
      .ext_evict(ext_evict),
      .rt_take_op(ext_cmt_valid &&
          (ext_read || (ext_write && ((ext_rmw != 2'b00) || !tp_dop_dirty)))),
      .rt_take_fill(fill_cap && d2_land),
      .ext_defer(ext_defer),
      .ext_row(ext_row),
      .wq_line_slots(wq_line_slots),
      .wq_tail_idx(wq_tail_idx),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .tp_rt_ready(tp_rt_ready),
      .tp_rt_done_valid(tp_rt_done_valid),
      .tp_rt_done_retry(tp_rt_done_retry),
      .tp_rt_done_wb(tp_rt_done_wb),
      .fill_credit_free(fill_credit_free),
      .d1_fill(d1_fill),
      .d2_fill(d2_fill),
      .d2_land(d2_land),
      .d2_land_idx(d2_land_idx),
      .d2_row(d2_row),
      .d2_tag(d2_tag),
      .fill_cap(fill_cap),
      .fill_bypass(fill_bypass),
      .grant_fill(grant_fill),
      .fill_rt_grant(fill_rt_grant),
      .merge_valid(merge_valid),
      .merge_rewrite(merge_rewrite),
      .merge_cancel(merge_cancel),
      .merge_scrub(merge_scrub),
      .merge_idx(merge_idx),
      .merge_row(merge_row),
      .merge_tag(merge_tag),
      .merge_halves(merge_halves),
      .merge_row_code(merge_row_code),
      .apply_valid(apply_valid),
      .apply_words(apply_words),
      .rt_row(rt_row),
      .fill_find_row(fill_find_row),
      .fill_find_tag(fill_find_tag),
      .rt_throttle(rt_throttle),
      .dt_ret_valid(dt_ret_valid),
      .dt_ret_write(dt_ret_write),
      .dt_ret_slot(dt_ret_slot),
      .dt_ret_resp(dt_ret_resp),
      .dt_ret_data(dt_ret_data),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .dt_wb_valid(dt_wb_valid),
      .dt_wb_idx(dt_wb_idx),
      .dt_wb_data(dt_wb_data),
      .dt_wb_strb(dt_wb_strb),
      .dt_wb_poison(dt_wb_poison),
      .dt_wb_drop(dt_wb_drop),
      .dt_wb_words(dt_wb_words),
      .dt_err_valid(dt_err_valid),
      .dt_err_code(dt_err_code),
      .dt_err_addr(dt_err_addr),
      .dt_rt_valid(dt_rt_valid),
      .dt_rt_tag(dt_rt_tag),
      .dt_rt_any(dt_rt_any),
      .dt_rt_room(dt_rt_room),
      .scrub_room(scrub_room)
  );

  assign wq_upd_valid = merge_valid && !merge_rewrite;

  // Drop stale rewrites
  // A rewrite is dropped when a newer write to the row is queued or the queue is busy. A scrub
  // rewrite is also dropped when a write landed after the scrub read, because the scrubber does
  // not wait for the queue.
  wire d0_push;
  wire scrub_stale;
  wire rewrite_ok;

  assign d0_push = ext_defer || ext_land;
  assign scrub_stale = merge_scrub && scrub_written;
  assign rewrite_ok = merge_valid && merge_rewrite && !wq_check_hit && !scrub_stale &&
      (wq_count < WQ_THROTTLE[WQ_W:0]);

  assign wq_push_valid = d0_push || rewrite_ok;
  assign wq_push_op = (ext_cmt_valid && (ext_reads_row || ext_write || ext_fill)) ||
      (init_done_reg && tp_dop_sys);
  assign wq_push_defer = d0_push && ext_defer;
  assign wq_push_rewrite = !d0_push;
  assign wq_push_row = d0_push ? ext_row : merge_row;
  assign wq_push_halves = d0_push ? (ext_fill ? 2'b11 : tp_dop_half) : merge_halves;

  akg_data_wq #(
      .DEPTH (WQ_DEPTH),
      .ROW_W (ROW_W),
      .WBUF_W(WBUF_W),
      .TAG_W (TAG_W)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(wq_push_valid),
      .push_op(wq_push_op),
      .push_defer(wq_push_defer),
      .push_rewrite(wq_push_rewrite),
      .push_row(wq_push_row),
      .push_halves(wq_push_halves),
      .push_kind(tp_dop_kind),
      .push_slot(tp_dop_slot),
      .push_half(tp_dop_half),
      .push_half_full(tp_dop_half_full),
      .push_wbuf(tp_dop_wbuf),
      .push_tag(tp_dop_tag),
      .push_dirty(tp_dop_dirty),
      .tail_idx(wq_tail_idx),
      .count(wq_count),
      .query_row(ext_row),
      .query_write_hit(wq_query_write_hit),
      .check_row(merge_row),
      .line_row(d2_row),
      .line_tag(d2_tag),
      .check_hit(wq_check_hit),
      .line_slots(wq_line_slots),
      .upd_valid(wq_upd_valid),
      .upd_idx(merge_idx),
      .upd_cancel(merge_cancel),
      .rewrite_valid(merge_valid && merge_rewrite),
      .merge_data(merge_row_code),
      .fill_valid(fill_done_valid),
      .fill_idx(fill_done_idx),
      .fill_data(fill_done_data),
      .head_valid(wq_head_valid),
      .head_defer(wq_head_defer),
      .head_ready(wq_head_ready),
      .head_idx(wq_head_idx),
      .head_row(wq_head_row),
      .head_halves(wq_head_halves),
      .head_data(wq_head_data),
      .head_kind(wq_head_kind),
      .head_slot(wq_head_slot),
      .head_half(wq_head_half),
      .head_half_full(wq_head_half_full),
      .head_wbuf(wq_head_wbuf),
      .head_tag(wq_head_tag),
      .head_dirty(wq_head_dirty),
      .land_go(land_go),
      .reissue_go(reissue)
  );

  // Merge fills and return targets

  akg_data_fill #(
      .DEPTH(FILL_DEPTH),
      .WQ_W (WQ_W),
      .ROW_W(ROW_W),
      .TAG_W(TAG_W)
  ) u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .cap_valid(fill_cap),
      .cap_land(d2_land),
      .cap_land_idx(d2_land_idx),
      .cap_ntgt(ms_dt_fill_ntgt),
      .cap_tgt_write(ms_dt_fill_tgt_write),
      .cap_tgt_slot(ms_dt_fill_tgt_slot),
      .cap_resp(ms_dt_fill_resp),
      .cap_data(ms_dt_fill_data),
      .cap_ue(fill_ue),
      .cap_ret_skip(fill_bypass),
      .cap_row(d2_row),
      .cap_tag(d2_tag),
      .write_valid(apply_valid),
      .write_row(merge_row),
      .write_tag(merge_tag),
      .write_words(apply_words),
      .wdb_req(fill_wdb_req),
      .wdb_slot(fill_wdb_slot),
      .wdb_grant(!d0_wdb),
      .wdb_data(fe_wdb_rd_data),
      .wdb_strb(fe_wdb_rd_strb),
      .wdb_ue(fe_wdb_rd_ue != 2'b00),
      .done_valid(fill_done_valid),
      .done_idx(fill_done_idx),
      .done_data(fill_done_data),
      .ret_req(fill_ret_req),
      .ret_write(fill_ret_write),
      .ret_slot(fill_ret_slot),
      .ret_resp(fill_ret_resp),
      .ret_data(fill_ret_data),
      .ret_grant(grant_fill),
      .rt_req(fill_rt_req),
      .rt_row(fill_rt_row),
      .rt_tag(fill_rt_tag),
      .rt_words(fill_rt_words),
      .rt_entry(fill_rt_entry),
      .rt_grant(fill_rt_grant),
      .find_row(fill_find_row),
      .find_tag(fill_find_tag),
      .find_hit(fill_find_hit),
      .find_entry(fill_find_entry),
      .settle_valid(fill_settle),
      .settle_entry(fill_settle_entry),
      .credit_free(fill_credit_free),
      .count(fill_count)
  );

  assign dt_rt_set = rt_row[ROW_W-1:WAY_W];
  assign dt_rt_way = rt_row[WAY_W-1:0];

  // Ask the tag pipe for bubbles
  // The queues are throttled early enough to absorb the ops that are already in the tag pipe.
  // A deferred head and a write-back row behind a forward read need a D0 cycle with no data op,
  // which a stream of commits never leaves, so both count as blocked work.
  wire free_d0;
  wire blocked;
  wire [FILL_W:0] fills_pending;
  wire throttle;

  assign free_d0 = init_done_reg && !d0_busy;
  assign blocked = (wq_head_ready && !land_go) || (fill_wdb_req && d0_wdb) ||
      (fill_ret_req && !grant_fill) || (wb_dt_cmp_valid && !dt_wb_cmp_ready) ||
      (fill_rt_req && !fill_rt_grant) || (wq_head_valid && wq_head_defer && d0_busy) ||
      (wb_dt_rd_wait && dt_wb_rd_valid);
  assign fills_pending = fill_count + {{FILL_W{1'b0}}, ext_cmt_valid && ext_fill} +
      {{FILL_W{1'b0}}, d1_fill} + {{FILL_W{1'b0}}, d2_fill};
  assign throttle = (wq_count >= WQ_THROTTLE[WQ_W:0]) || (fills_pending >= FILL_THROTTLE[FILL_W:0]);

  akg_data_hold #(
      .CREDIT_W(CREDIT_W)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done_reg),
      .free(free_d0),
      .blocked(blocked),
      .throttle(throttle),
      .throttle_half(rt_throttle),
      .hold_req(dt_hold_req)
  );

endmodule
