// Data array stages D1 to D3
`include "akg_defs.vh"

module akg_data_stage #(
    parameter SET_W       = 11,
    parameter WAY_W       = 4,
    parameter WBUF_W      = 4,
    parameter TAG_W       = 34 - SET_W,
    parameter WQ_W        = 4,
    parameter WQ_DEPTH    = 16,
    parameter FILL_W      = 3,
    parameter RT_DEPTH    = 16,
    parameter RT_THROTTLE = 4,
    parameter ROW_W       = SET_W + WAY_W,
    parameter ROW_BITS    = 288
) (
    input wire clk,
    input wire rst_n,
    input wire iss_valid,
    input wire [`AKG_DOP_W-1:0] iss_kind,
    input wire [ROW_W-1:0] iss_row,
    input wire [`AKG_SLOT_W-1:0] iss_slot,
    input wire [1:0] iss_banks,
    input wire [WBUF_W-1:0] iss_wbuf,
    input wire [WQ_W-1:0] iss_land_idx,
    input wire [TAG_W-1:0] iss_tag,
    input wire iss_clean,
    input wire reissue,
    input wire ext_land,
    input wire scrub_go,
    input wire [ROW_W-1:0] scrub_row,
    input wire scrub_written,
    input wire tp_dop_write,
    input wire [1:0] tp_dop_resp,
    input wire [TAG_W-1:0] tp_dop_tag,
    input wire [ROW_BITS-1:0] bank_rdata0,
    input wire [ROW_BITS-1:0] bank_rdata1,
    input wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data,
    input wire [63:0] fe_wdb_rd_strb,
    input wire [1:0] fe_wdb_rd_ue,
    input wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data,
    input wire [1:0] wb_dt_rd_ue,
    input wire ms_dt_fill_valid,
    input wire [2:0] ms_dt_fill_ntgt,
    input wire [3:0] ms_dt_fill_tgt_write,
    input wire [`AKG_SLOT_W-1:0] fill_first_slot,
    input wire [1:0] ms_dt_fill_resp,
    input wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data,
    input wire [7:0] fill_ue,
    input wire fill_ret_req,
    input wire fill_ret_write,
    input wire [`AKG_SLOT_W-1:0] fill_ret_slot,
    input wire [3:0] fill_ret_resp,
    input wire [`AKG_LINE_BITS-1:0] fill_ret_data,
    input wire fill_rt_req,
    input wire [ROW_W-1:0] fill_rt_row,
    input wire [TAG_W-1:0] fill_rt_tag,
    input wire [7:0] fill_rt_words,
    input wire [FILL_W-1:0] fill_rt_entry,
    input wire fill_find_hit,
    input wire [FILL_W-1:0] fill_find_entry,
    input wire fill_settle,
    input wire [FILL_W-1:0] fill_settle_entry,
    input wire fill_credit_free,
    input wire ext_valid,
    input wire ext_fill,
    input wire ext_evict,
    input wire rt_take_op,
    input wire rt_take_fill,
    input wire ext_defer,
    input wire [ROW_W-1:0] ext_row,
    input wire [WQ_DEPTH-1:0] wq_line_slots,
    input wire [WQ_W-1:0] wq_tail_idx,
    input wire wb_dt_cmp_valid,
    input wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input wire [1:0] wb_dt_cmp_resp,
    input wire tp_rt_ready,
    input wire tp_rt_done_valid,
    input wire tp_rt_done_retry,
    input wire tp_rt_done_wb,
    output wire d1_fill,
    output wire d2_fill,
    output wire d2_land,
    output wire [WQ_W-1:0] d2_land_idx,
    output wire [ROW_W-1:0] d2_row,
    output wire [TAG_W-1:0] d2_tag,
    output wire fill_cap,
    output wire fill_bypass,
    output wire grant_fill,
    output wire fill_rt_grant,
    output wire merge_valid,
    output wire merge_rewrite,
    output wire merge_cancel,
    output wire merge_scrub,
    output wire [WQ_W-1:0] merge_idx,
    output wire [ROW_W-1:0] merge_row,
    output wire [TAG_W-1:0] merge_tag,
    output wire [1:0] merge_halves,
    output wire [575:0] merge_row_code,
    output wire apply_valid,
    output wire [7:0] apply_words,
    output wire [ROW_W-1:0] rt_row,
    output wire [ROW_W-1:0] fill_find_row,
    output wire [TAG_W-1:0] fill_find_tag,
    output wire rt_throttle,
    output wire dt_ret_valid,
    output wire dt_ret_write,
    output wire [`AKG_SLOT_W-1:0] dt_ret_slot,
    output wire [3:0] dt_ret_resp,
    output wire [`AKG_LINE_BITS-1:0] dt_ret_data,
    output wire dt_wb_cmp_ready,
    output wire dt_wb_valid,
    output wire [WBUF_W-1:0] dt_wb_idx,
    output wire [`AKG_LINE_BITS-1:0] dt_wb_data,
    output wire [63:0] dt_wb_strb,
    output wire dt_wb_poison,
    output wire dt_wb_drop,
    output wire [7:0] dt_wb_words,
    output wire dt_err_valid,
    output wire [`AKG_ERR_W-1:0] dt_err_code,
    output wire [`AKG_ADDR_W-1:0] dt_err_addr,
    output wire dt_rt_valid,
    output wire [TAG_W-1:0] dt_rt_tag,
    output wire dt_rt_any,
    output wire dt_rt_room,
    output wire scrub_room
);

  localparam HALF_BITS = 256;

  genvar word;
  localparam ERR_ADDR_PAD_W = `AKG_ADDR_W - ROW_W - 6;
  localparam [ERR_ADDR_PAD_W-1:0] ERR_ADDR_PAD = {ERR_ADDR_PAD_W{1'b0}};

  // Stage ops through D1 and D2
  reg d1_valid_reg;
  reg [`AKG_DOP_W-1:0] d1_kind_reg;
  reg [ROW_W-1:0] d1_row_reg;
  reg [`AKG_SLOT_W-1:0] d1_slot_reg;
  reg d1_write_reg;
  reg [1:0] d1_resp_reg;
  reg [1:0] d1_banks_reg;
  reg [WBUF_W-1:0] d1_wbuf_reg;
  reg [WQ_W-1:0] d1_land_idx_reg;
  reg d1_land_reg;
  reg d1_scrub_reg;
  reg d1_clean_reg;
  reg [TAG_W-1:0] d1_tag_reg;
  reg d1_reissue_reg;
  reg d2_valid_reg;
  reg [`AKG_DOP_W-1:0] d2_kind_reg;
  reg [ROW_W-1:0] d2_row_reg;
  reg [`AKG_SLOT_W-1:0] d2_slot_reg;
  reg d2_write_reg;
  reg [1:0] d2_resp_reg;
  reg [1:0] d2_banks_reg;
  reg [WBUF_W-1:0] d2_wbuf_reg;
  reg [WQ_W-1:0] d2_land_idx_reg;
  reg d2_land_reg;
  reg d2_scrub_reg;
  reg d2_clean_reg;
  reg [TAG_W-1:0] d2_tag_reg;
  reg d2_reissue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d1_scrub_reg <= 1'b0;
      d2_scrub_reg <= 1'b0;
    end else begin
      d1_valid_reg <= iss_valid;
      d2_valid_reg <= d1_valid_reg;
      d1_scrub_reg <= scrub_go;
      d2_scrub_reg <= d1_scrub_reg;
    end
  end

  // Carry the clean flag and tag
  always @(posedge clk) begin
    d1_clean_reg <= iss_clean;
    d2_clean_reg <= d1_clean_reg;
    d1_tag_reg   <= iss_tag;
    d2_tag_reg   <= d1_tag_reg;
  end

  always @(posedge clk) begin
    d1_reissue_reg <= reissue;
    d2_reissue_reg <= d1_reissue_reg;
  end

  always @(posedge clk) begin
    d1_kind_reg <= iss_kind;
    d1_row_reg <= scrub_go ? scrub_row : iss_row;
    d1_slot_reg <= iss_slot;
    d1_write_reg <= tp_dop_write;
    d1_resp_reg <= tp_dop_resp;
    d1_banks_reg <= iss_banks;
    d1_wbuf_reg <= iss_wbuf;
    d1_land_idx_reg <= iss_land_idx;
    d1_land_reg <= ext_land;
    d2_kind_reg <= d1_kind_reg;
    d2_row_reg <= d1_row_reg;
    d2_slot_reg <= d1_slot_reg;
    d2_write_reg <= d1_write_reg;
    d2_resp_reg <= d1_resp_reg;
    d2_banks_reg <= d1_banks_reg;
    d2_wbuf_reg <= d1_wbuf_reg;
    d2_land_idx_reg <= d1_land_idx_reg;
    d2_land_reg <= d1_land_reg;
  end

  assign d1_fill = d1_valid_reg && (d1_kind_reg == `AKG_DOP_FILL);
  assign d2_fill = d2_valid_reg && (d2_kind_reg == `AKG_DOP_FILL);
  assign d2_land = d2_land_reg;
  assign d2_land_idx = d2_land_idx_reg;
  assign d2_row = d2_row_reg;
  assign d2_tag = d2_tag_reg;

  // Correct both halves at D2
  wire [HALF_BITS-1:0] corr_half[0:1];
  wire [3:0] single_error[0:1];
  wire [3:0] double_error[0:1];

  akg_data_row_dec u_dec0 (
      .row(bank_rdata0),
      .data(corr_half[0]),
      .single_error(single_error[0]),
      .double_error(double_error[0])
  );

  akg_data_row_dec u_dec1 (
      .row(bank_rdata1),
      .data(corr_half[1]),
      .single_error(single_error[1]),
      .double_error(double_error[1])
  );

  wire [`AKG_LINE_BITS-1:0] corr_line;
  wire d2_read;
  wire d2_write;
  wire d2_evict;
  wire d2_wthru;
  wire d2_fwd;
  wire d2_resp;
  wire [1:0] ue_half;
  wire [7:0] ue_words;
  wire [1:0] ce_half;
  wire ue_any;
  wire ce_any;
  wire write_fail;
  wire [1:0] read_banks;
  wire [1:0] rewrite_halves;

  assign corr_line = {corr_half[1], corr_half[0]};
  assign d2_read = d2_valid_reg && (d2_kind_reg == `AKG_DOP_READ);
  assign d2_write = d2_valid_reg && (d2_kind_reg == `AKG_DOP_WRITE);
  assign d2_evict = d2_valid_reg && (d2_kind_reg == `AKG_DOP_EVICT);
  assign d2_wthru = d2_valid_reg && (d2_kind_reg == `AKG_DOP_WTHRU);
  assign d2_fwd = d2_valid_reg && (d2_kind_reg == `AKG_DOP_FWD);
  assign d2_resp = d2_valid_reg && (d2_kind_reg == `AKG_DOP_RESP);
  assign read_banks = (d2_banks_reg & {2{d2_valid_reg}}) | {2{d2_scrub_reg}};
  assign ue_half = {|double_error[1], |double_error[0]} & read_banks;
  assign ce_half = {|single_error[1], |single_error[0]} & read_banks;
  assign ue_any = |ue_half;
  assign ue_words = {double_error[1] & {4{read_banks[1]}}, double_error[0] & {4{read_banks[0]}}};
  assign ce_any = |ce_half;
  assign write_fail = d2_write && (ue_any || (fe_wdb_rd_ue != 2'b00));
  assign rewrite_halves = (d2_read || d2_evict || d2_scrub_reg) ? (ce_half & ~ue_half) : 2'b00;

  // Share the return port
  wire [7:0] evict_words;

  assign fill_cap = d2_valid_reg && (d2_kind_reg == `AKG_DOP_FILL) && ms_dt_fill_valid;

  akg_data_ret u_ret (
      .clk(clk),
      .rst_n(rst_n),
      .d2_read(d2_read),
      .d2_write(d2_write),
      .d2_fwd(d2_fwd),
      .d2_resp(d2_resp),
      .d2_fill(d2_valid_reg && (d2_kind_reg == `AKG_DOP_FILL)),
      .d2_op_write(d2_write_reg),
      .d2_resp_code(d2_resp_reg),
      .d2_slot(d2_slot_reg),
      .ue_half(ue_half),
      .write_fail(write_fail),
      .corr_line(corr_line),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .fill_cap(fill_cap),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .fill_first_slot(fill_first_slot),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .ms_dt_fill_ue(fill_ue),
      .bypass(fill_bypass),
      .fill_ret_req(fill_ret_req),
      .fill_ret_write(fill_ret_write),
      .fill_ret_slot(fill_ret_slot),
      .fill_ret_resp(fill_ret_resp),
      .fill_ret_data(fill_ret_data),
      .fill_grant(grant_fill),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .dt_wb_cmp_ready(dt_wb_cmp_ready),
      .dt_ret_valid(dt_ret_valid),
      .dt_ret_write(dt_ret_write),
      .dt_ret_slot(dt_ret_slot),
      .dt_ret_resp(dt_ret_resp),
      .dt_ret_data(dt_ret_data)
  );

  // Pass data to the write-back buffer
  reg wb_valid_reg;
  reg [WBUF_W-1:0] wb_idx_reg;
  reg [`AKG_LINE_BITS-1:0] wb_data_reg;
  reg [63:0] wb_strb_reg;
  reg wb_poison_reg;
  reg wb_drop_reg;
  reg [7:0] wb_words_reg;
  wire [63:0] evict_strobes;

  // Strobe the bytes of the masked words
  generate
    for (word = 0; word < 8; word = word + 1) begin : g_strobe
      assign evict_strobes[word*8+:8] = {8{evict_words[word]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
      wb_drop_reg  <= 1'b0;
    end else begin
      wb_valid_reg <= d2_evict || d2_wthru;
      if (d2_evict || d2_wthru)
        wb_drop_reg <= d2_evict ? (evict_words == 8'h00) : (fe_wdb_rd_ue != 2'b00);
    end
  end

  always @(posedge clk) begin
    if (d2_evict || d2_wthru) begin
      wb_idx_reg <= d2_wbuf_reg;
      wb_data_reg <= d2_evict ? corr_line : fe_wdb_rd_data;
      wb_strb_reg <= d2_evict ? evict_strobes : fe_wdb_rd_strb;
      wb_poison_reg <= d2_evict && ((ue_words & evict_words) != 8'h00);
      wb_words_reg <= d2_evict ? evict_words : 8'hff;
    end
  end

  assign dt_wb_valid = wb_valid_reg;
  assign dt_wb_idx = wb_idx_reg;
  assign dt_wb_data = wb_data_reg;
  assign dt_wb_strb = wb_strb_reg;
  assign dt_wb_poison = wb_poison_reg;
  assign dt_wb_drop = wb_drop_reg;
  assign dt_wb_words = wb_words_reg;

  // Report array errors
  reg err_valid_reg;
  reg [`AKG_ERR_W-1:0] err_code_reg;
  reg [ROW_W-1:0] err_row_reg;

  always @(posedge clk) begin
    if (!rst_n) err_valid_reg <= 1'b0;
    else err_valid_reg <= ue_any || ce_any;
  end

  // Load the code in every cycle
  // It is read only with dt_err_valid, which keeps the late decoder flags off the enables.
  always @(posedge clk) begin
    err_code_reg <= ue_any ? `AKG_ERR_DATA_UE : `AKG_ERR_DATA_CE;
    err_row_reg  <= d2_row_reg;
  end

  assign dt_err_valid = err_valid_reg;
  assign dt_err_code  = err_code_reg;
  // Place the set and way
  assign dt_err_addr  = {ERR_ADDR_PAD, err_row_reg[WAY_W-1:0], err_row_reg[ROW_W-1:WAY_W], 6'd0};

  // Merge write data at D3
  akg_data_merge #(
      .ROW_W(ROW_W),
      .TAG_W(TAG_W),
      .WQ_W (WQ_W)
  ) u_merge (
      .clk(clk),
      .rst_n(rst_n),
      .d2_write(d2_write),
      .d2_scrub(d2_scrub_reg),
      .d2_fail(write_fail),
      .d2_land_idx(d2_land_idx_reg),
      .d2_row(d2_row_reg),
      .d2_tag(d2_tag_reg),
      .rewrite_halves(rewrite_halves),
      .corr_line(corr_line),
      .wdb_data(fe_wdb_rd_data),
      .wdb_strb(fe_wdb_rd_strb),
      .merge_valid(merge_valid),
      .merge_rewrite(merge_rewrite),
      .merge_cancel(merge_cancel),
      .merge_scrub(merge_scrub),
      .merge_idx(merge_idx),
      .merge_row(merge_row),
      .merge_tag(merge_tag),
      .merge_halves(merge_halves),
      .merge_code(merge_row_code)
  );

  // Mark a write that lands in the array and the words it changes
  wire [7:0] d2_words;
  reg [7:0] apply_words_reg;

  assign apply_valid = merge_valid && !merge_rewrite && !merge_cancel;

  generate
    for (word = 0; word < 8; word = word + 1) begin : g_word
      assign d2_words[word] = |fe_wdb_rd_strb[word*8+:8];
    end
  endgenerate

  always @(posedge clk) begin
    apply_words_reg <= d2_words;
  end

  assign apply_words = apply_words_reg;

  // Queue retires
  // A fill's retire takes the raise port in a cycle whose D2 op cannot fail, which is known from
  // registers, so the array's read data never reaches the fill queue's pop. A read or a failed
  // write of a clean line and a fill know which words the line holds that memory lacks. Every
  // other raise takes the whole line. A refused write of a clean line raises too, because the tag
  // pipe has already marked the line dirty, and the retire drops it unless an applied write
  // changed it.
  wire d2_may_fail;
  wire d2_may_raise;
  wire refused_clean;
  wire op_raise;
  wire fill_raise;

  assign d2_may_fail = d2_read || d2_write || d2_scrub_reg;
  assign d2_may_raise = d2_read || (d2_write && ((d2_banks_reg != 2'b00) || d2_clean_reg)) ||
      d2_scrub_reg;
  assign refused_clean = d2_write && d2_clean_reg && (fe_wdb_rd_ue != 2'b00);
  assign op_raise = (ue_any && d2_may_fail) || refused_clean;
  assign fill_rt_grant = !d2_may_fail;
  assign fill_raise = fill_rt_req && fill_rt_grant;

  // Give back credits a cycle late
  // The decoder flags and the fill queue's pop come late, and a credit held a cycle longer only
  // keeps the room flag low for that cycle.
  reg free_op_reg;
  reg free_fill_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_op_reg   <= 1'b0;
      free_fill_reg <= 1'b0;
    end else begin
      free_op_reg   <= d2_may_raise && !op_raise;
      free_fill_reg <= fill_credit_free;
    end
  end

  akg_data_retire #(
      .DEPTH(RT_DEPTH),
      .THROTTLE(RT_THROTTLE),
      .WQ_DEPTH(WQ_DEPTH),
      .ROW_W(ROW_W),
      .TAG_W(TAG_W),
      .FILL_W(FILL_W)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .fail_valid(op_raise || fill_raise),
      .fail_row(fill_raise ? fill_rt_row : d2_row_reg),
      .fail_tag(fill_raise ? fill_rt_tag : (d2_scrub_reg ? {TAG_W{1'b0}} : d2_tag_reg)),
      .fail_scrub(d2_scrub_reg),
      .fail_known(fill_raise || ((d2_read || d2_write) && d2_clean_reg)),
      .fail_words(fill_raise ? fill_rt_words : {8{!((d2_read || d2_write) && d2_clean_reg)}}),
      .fill_raise(fill_raise),
      .fill_raise_row(fill_rt_row),
      .fill_raise_tag(fill_rt_tag),
      .fill_raise_words(fill_rt_words),
      .fill_raise_entry(fill_rt_entry),
      .scrub_stale(scrub_written),
      .fill_valid(ext_valid && ext_fill),
      .fill_row(ext_row),
      .apply_valid(apply_valid),
      .apply_row(merge_row),
      .apply_row_next(d2_row_reg),
      .apply_tag(merge_tag),
      .apply_tag_next(d2_tag_reg),
      .apply_words(apply_words_reg),
      .apply_slots(wq_line_slots),
      .evict_row(d2_row_reg),
      .evict_tag(d2_tag_reg),
      .evict_words(evict_words),
      .defer_valid(ext_defer),
      .defer_evict(ext_evict),
      .defer_idx(wq_tail_idx),
      .defer_row(ext_row),
      .defer_tag(tp_dop_tag),
      .reissue_valid(d2_reissue_reg),
      .reissue_idx(d2_land_idx_reg),
      .snap_row(fill_find_row),
      .snap_tag(fill_find_tag),
      .snap_fill_hit(fill_find_hit),
      .snap_fill_entry(fill_find_entry),
      .fill_settle(fill_settle),
      .fill_settle_entry(fill_settle_entry),
      .take_op(rt_take_op),
      .take_scrub(scrub_go),
      .take_fill(rt_take_fill),
      .free_op(free_op_reg),
      .free_fill(free_fill_reg),
      .room(dt_rt_room),
      .scrub_room(scrub_room),
      .rt_valid(dt_rt_valid),
      .rt_row(rt_row),
      .rt_tag(dt_rt_tag),
      .rt_any(dt_rt_any),
      .rt_ready(tp_rt_ready),
      .done_valid(tp_rt_done_valid),
      .done_retry(tp_rt_done_retry),
      .done_wb(tp_rt_done_wb),
      .throttle(rt_throttle)
  );

endmodule
