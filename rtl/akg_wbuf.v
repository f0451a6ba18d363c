// Write-back buffer and memory manager
`include "akg_defs.vh"

module akg_wbuf #(
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS)
) (
    input wire clk,
    input wire rst_n,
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
    input wire m_axi_arready,
    input wire [`AKG_MID_W-1:0] m_axi_rid,
    input wire [`AKG_BEAT_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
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
    input wire m_axi_awready,
    output wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`AKG_MID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    input wire tp_t1_valid,
    input wire [`AKG_LINE_W-1:0] tp_t1_line,
    input wire ms_fetch_valid,
    input wire [MSHR_W-1:0] ms_fetch_idx,
    input wire ms_fetch_taken,
    input wire [`AKG_LINE_W-1:0] ms_fetch_taken_line,
    input wire [`AKG_LINE_W-1:0] ms_fetch_kept_line,
    output wire wb_fetch_ready,
    output wire wb_ms_r_valid,
    output wire [MSHR_W-1:0] wb_ms_r_idx,
    output wire wb_ms_r_last,
    output wire [`AKG_BEAT_W-1:0] wb_ms_r_data,
    output wire [1:0] wb_ms_r_resp,
    output wire wb_t2_hit,
    output wire [WBUF_W-1:0] wb_t2_idx,
    output wire wb_t2_fwd,
    output wire wb_free_valid,
    output wire [WBUF_W-1:0] wb_free_idx,
    input wire tp_wb_alloc_valid,
    input wire [WBUF_W-1:0] tp_wb_alloc_idx,
    input wire [`AKG_LINE_W-1:0] tp_wb_alloc_line,
    input wire tp_wb_alloc_wthru,
    input wire [`AKG_SLOT_W-1:0] tp_wb_alloc_slot,
    input wire dt_wb_valid,
    input wire [WBUF_W-1:0] dt_wb_idx,
    input wire [`AKG_LINE_BITS-1:0] dt_wb_data,
    input wire [63:0] dt_wb_strb,
    input wire dt_wb_poison,
    input wire [7:0] dt_wb_words,
    input wire dt_wb_drop,
    input wire dt_wb_rd_valid,
    input wire [WBUF_W-1:0] dt_wb_rd_idx,
    output wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data,
    output wire [1:0] wb_dt_rd_ue,
    output wire wb_dt_rd_wait,
    output wire wb_dt_cmp_valid,
    output wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    output wire [1:0] wb_dt_cmp_resp,
    input wire dt_wb_cmp_ready,
    output wire [WBUFS-1:0] wb_busy,
    output wire [WBUFS-1:0] wb_free_pulse,
    output wire wb_fail_valid,
    output wire [`AKG_LINE_W-1:0] wb_fail_line,
    output wire wb_fill_err_valid,
    output wire [`AKG_ERR_W-1:0] wb_fill_err_code,
    output wire [`AKG_ADDR_W-1:0] wb_fill_err_addr,
    output wire wb_wr_err_valid,
    output wire [`AKG_ERR_W-1:0] wb_wr_err_code,
    output wire [`AKG_ADDR_W-1:0] wb_wr_err_addr,
    output wire wb_ram_err_valid,
    output wire [`AKG_ERR_W-1:0] wb_ram_err_code,
    output wire [`AKG_ADDR_W-1:0] wb_ram_err_addr
);

  localparam LINE_W = `AKG_LINE_W;
  localparam BEAT_W = `AKG_BEAT_W;
  localparam STRB_W = 64;
  localparam WORDS = 2 * BEAT_W / 64;
  localparam DATA_ROW_W = WORDS * 72;
  localparam STRB_ROW_W = 72;
  localparam [3:0] RAM_ID = 4'd3;
  localparam HOLD_ROWS = 4;
  localparam HOLD_W = 2;

  // Entry state
  reg     [      WBUFS-1:0] valid_reg;
  reg     [      WBUFS-1:0] valid_next;
  reg     [      WBUFS-1:0] wthru_reg;
  reg     [      WBUFS-1:0] arrived_reg;
  reg     [      WBUFS-1:0] poison_reg;
  reg     [      WBUFS-1:0] retried_reg;
  reg     [      WBUFS-1:0] send_reg;
  reg     [      WBUFS-1:0] done_reg;
  reg     [      WBUFS-1:0] cmp_reg;
  reg     [      WBUFS-1:0] logged_reg;
  reg     [            7:0] words_reg        [0:WBUFS-1];
  reg     [     LINE_W-1:0] line_reg         [0:WBUFS-1];
  reg     [`AKG_SLOT_W-1:0] slot_reg         [0:WBUFS-1];
  reg     [            1:0] bresp_reg        [0:WBUFS-1];
  (* keep *) reg            run_reg;

  // Registered B response
  reg                       b_valid_reg;
  reg     [     WBUF_W-1:0] b_idx_reg;
  reg     [     LINE_W-1:0] b_line_reg;
  reg     [            1:0] b_resp_reg;

  // Free entry
  reg                       free_valid_reg;
  reg     [     WBUF_W-1:0] free_idx_reg;
  reg     [     WBUF_W-1:0] free_idx_next;

  // Lookup results
  reg                       t2_hit_reg;
  reg     [     WBUF_W-1:0] t2_idx_reg;
  reg                       t2_fwd_reg;
  reg     [      WBUFS-1:0] cam_hit;
  reg     [     WBUF_W-1:0] cam_idx;
  reg                       cam_fwd;

  reg     [      WBUFS-1:0] taken_match;
  reg     [      WBUFS-1:0] kept_match;

  reg     [     WBUF_W-1:0] read_pick;
  reg     [     WBUF_W-1:0] read_last_reg;
  reg                       rd_wait_reg;


  // Row reads
  reg                       read1_valid_reg;
  (* keep *) reg            read1_load_reg;
  reg                       read2_valid_reg;
  reg                       row_wthru_reg;
  reg     [     WBUF_W-1:0] read1_idx_reg;
  reg     [     WBUF_W-1:0] read2_idx_reg;
  reg                       fwd1_valid_reg;
  reg                       fwd2_valid_reg;
  reg     [     WBUF_W-1:0] fwd1_idx_reg;
  reg     [     WBUF_W-1:0] fwd2_idx_reg;


  // Completion offer
  reg                       cmp_valid_reg;
  reg     [     WBUF_W-1:0] cmp_idx_reg;
  reg     [`AKG_SLOT_W-1:0] cmp_slot_reg;
  reg     [            1:0] cmp_resp_reg;
  reg     [     WBUF_W-1:0] cmp_pick;

  // Error events
  reg                       wr_err_valid_reg;
  reg     [ `AKG_ERR_W-1:0] wr_err_code_reg;
  reg     [     LINE_W-1:0] wr_err_line_reg;
  reg                       ram_err_valid_reg;
  reg     [ `AKG_ERR_W-1:0] ram_err_code_reg;
  reg     [     WBUF_W-1:0] ram_err_row_reg;

  wire                      fetch_hazard;
  wire                      aw_start;
  wire                      cand_valid;
  wire    [     WBUF_W-1:0] cand_idx;
  wire    [     LINE_W-1:0] cand_line;
  wire                      cand_poison;
  wire    [       HOLD_W:0] hold_count;
  wire    [       HOLD_W:0] hold_used;
  wire                      w_done;
  wire                      row_wait;
  wire                      w_read;
  wire                      ram_rd_en;
  wire    [     WBUF_W-1:0] ram_rd_addr;
  wire    [ DATA_ROW_W-1:0] data_row_in;
  wire    [ STRB_ROW_W-1:0] strb_row_in;
  wire    [ DATA_ROW_W-1:0] data_row_out;
  wire    [ STRB_ROW_W-1:0] strb_row_out;
  wire    [   2*BEAT_W-1:0] row_data;
  wire    [     STRB_W-1:0] row_strb;
  wire    [      WORDS-1:0] data_single;
  wire    [      WORDS-1:0] data_double;
  wire                      strb_single;
  wire                      strb_double;
  wire                      row_wthru;
  wire                      row_ue;
  wire                      row_ce;
  wire                      row_poison;
  wire                      row_refused;
  wire                      row_hold;
  wire    [      WORDS-1:0] row_words;
  wire    [     STRB_W-1:0] row_word_strb;
  wire                      ram_log_ue;
  wire                      ram_ue;
  wire                      ram_ce;
  wire    [     WBUF_W-1:0] ram_err_idx;
  wire                      ram_err_log;
  wire    [      WBUFS-1:0] ram_err_log_sel;
  wire                      b_take;
  wire    [     WBUF_W-1:0] b_idx;
  wire                      b_error;
  wire                      b_free;
  wire                      b_retry;
  wire                      b_log;
  wire    [ `AKG_ERR_W-1:0] b_log_code;
  wire                      cmp_load;
  wire                      cmp_start;
  wire                      cmp_taken;
  wire    [      WBUFS-1:0] alloc_sel;
  wire    [      WBUFS-1:0] data_sel;
  wire    [      WBUFS-1:0] drop_sel;
  wire    [      WBUFS-1:0] read_sel;
  wire    [      WBUFS-1:0] b_sel;
  wire    [      WBUFS-1:0] refuse_sel;
  wire    [      WBUFS-1:0] cmp_sel;
  wire    [      WBUFS-1:0] taken_sel;
  wire    [      WBUFS-1:0] free_sel;
  wire                      unused_ids;
  integer                   i;

  // Pick the lowest set bit
  function automatic [WBUF_W-1:0] lowest;
    input [WBUFS-1:0] vector;
    integer k;
    begin
      lowest = {WBUF_W{1'b0}};
      for (k = WBUFS - 1; k >= 0; k = k - 1) begin
        if (vector[k]) lowest = k[WBUF_W-1:0];
      end
    end
  endfunction

  // Pick round robin after the last grant
  function automatic [WBUF_W-1:0] rotate_pick;
    input [WBUFS-1:0] vector;
    input [WBUF_W-1:0] last;
    reg [WBUFS-1:0] upper;
    begin
      upper = vector & ~({WBUFS{1'b1}} >> (WBUFS - 1 - {{(32 - WBUF_W) {1'b0}}, last}));
      rotate_pick = (|upper) ? lowest(upper) : lowest(vector);
    end
  endfunction

  // Leave out unused ID bits
  assign unused_ids = &{1'b0, m_axi_rid, m_axi_bid};

  // Hold readies low in reset
  // The flag is marked keep, because it equals the reset copies of other units and synthesis
  // would otherwise join them into one register that resets every MSHR entry and counter.
  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // Register B responses
  // Every B is taken, and the entry acts on it one cycle later so that no manager input
  // reaches the free, the failed-line report or the entry state. The entry stays valid,
  // and visible to the CAM, until then.
  always @(posedge clk) begin
    if (!rst_n) b_valid_reg <= 1'b0;
    else b_valid_reg <= m_axi_bvalid && run_reg;
  end

  // The entry's line is taken beside its index, because a line stays fixed while its entry is
  // busy, and the failed-line table would otherwise wait for a select by the registered index.
  always @(posedge clk) begin
    b_idx_reg  <= m_axi_bid[WBUF_W-1:0];
    b_resp_reg <= m_axi_bresp;
    b_line_reg <= line_reg[m_axi_bid[WBUF_W-1:0]];
  end

  // Decode the registered response
  assign b_take = b_valid_reg;
  assign b_idx = b_idx_reg;
  assign b_error = b_resp_reg[1];
  assign b_retry = b_take && !wthru_reg[b_idx] && b_error && !retried_reg[b_idx];
  assign b_free = b_take && !wthru_reg[b_idx] && !b_retry;
  assign b_log = b_take && b_error && (wthru_reg[b_idx] || retried_reg[b_idx]);
  assign b_log_code = wthru_reg[b_idx] ? `AKG_ERR_WTHRU : `AKG_ERR_WBACK;

  // Check rows before their address goes out
  // An eviction counts only the words it writes, so an uncorrectable word outside a strobed
  // eviction's mask neither poisons it nor is logged. An uncorrectable eviction row goes out once,
  // with poison. A write-through with an uncorrectable data or strobe row sends nothing and
  // completes with SLVERR. Strobes of an eviction come from its word mask, never from the strobe
  // RAM.
  // The refusal gates the writes of a whole held row, so it is formed from registers alone. A
  // write-through row counts every word.
  assign row_wthru = row_wthru_reg;
  assign row_words = row_wthru ? {WORDS{1'b1}} : words_reg[read2_idx_reg];
  assign row_ue = (|(data_double & row_words)) || (row_wthru && strb_double);
  assign row_ce = (|(data_single & row_words)) || (row_wthru && strb_single);
  assign row_poison = poison_reg[read2_idx_reg] || row_ue;
  assign row_refused = read2_valid_reg && row_wthru && ((|data_double) || strb_double);
  assign row_hold = read2_valid_reg && !row_refused;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word_strb
      assign row_word_strb[8*word+:8] = {8{row_words[word]}};
    end
  endgenerate

  // Select entries
  assign alloc_sel = {{(WBUFS - 1) {1'b0}}, tp_wb_alloc_valid} << tp_wb_alloc_idx;
  assign data_sel = dt_wb_valid ? {{(WBUFS - 1) {1'b0}}, 1'b1} << dt_wb_idx : {WBUFS{1'b0}};
  assign drop_sel = dt_wb_drop ? data_sel : {WBUFS{1'b0}};
  assign read_sel = {{(WBUFS - 1) {1'b0}}, w_read} << read_pick;
  assign b_sel = {{(WBUFS - 1) {1'b0}}, b_take} << b_idx;
  assign refuse_sel = {{(WBUFS - 1) {1'b0}}, row_refused} << read2_idx_reg;
  assign cmp_sel = {{(WBUFS - 1) {1'b0}}, cmp_start} << cmp_pick;
  assign taken_sel = {{(WBUFS - 1) {1'b0}}, cmp_taken} << cmp_idx_reg;
  assign free_sel = ({WBUFS{b_free}} & b_sel) | taken_sel | (drop_sel & ~wthru_reg);

  // Update entry control state
  always @(*) begin
    valid_next = (valid_reg & ~free_sel) | alloc_sel;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {WBUFS{1'b0}};
      wthru_reg   <= {WBUFS{1'b0}};
      arrived_reg <= {WBUFS{1'b0}};
      poison_reg  <= {WBUFS{1'b0}};
      retried_reg <= {WBUFS{1'b0}};
      send_reg    <= {WBUFS{1'b0}};
      done_reg    <= {WBUFS{1'b0}};
      cmp_reg     <= {WBUFS{1'b0}};
      logged_reg  <= {WBUFS{1'b0}};
    end else begin
      valid_reg <= valid_next;
      for (i = 0; i < WBUFS; i = i + 1) begin
        if (alloc_sel[i]) begin
          wthru_reg[i]   <= tp_wb_alloc_wthru;
          arrived_reg[i] <= 1'b0;
          poison_reg[i]  <= 1'b0;
          retried_reg[i] <= 1'b0;
          send_reg[i]    <= 1'b0;
          done_reg[i]    <= 1'b0;
          cmp_reg[i]     <= 1'b0;
          logged_reg[i]  <= 1'b0;
        end
        if (data_sel[i] && !dt_wb_drop) begin
          arrived_reg[i] <= 1'b1;
          poison_reg[i]  <= dt_wb_poison;
          send_reg[i]    <= 1'b1;
        end
        if (drop_sel[i] && wthru_reg[i]) begin
          done_reg[i] <= 1'b1;
          cmp_reg[i]  <= 1'b1;
        end
        if (read_sel[i]) send_reg[i] <= 1'b0;
        if (row_hold && read2_idx_reg == i[WBUF_W-1:0] && row_ue) poison_reg[i] <= 1'b1;
        if (refuse_sel[i]) begin
          done_reg[i] <= 1'b1;
          cmp_reg[i]  <= 1'b1;
        end
        if (ram_err_log_sel[i]) logged_reg[i] <= 1'b1;
        if (b_sel[i]) begin
          if (b_retry) begin
            retried_reg[i] <= 1'b1;
            send_reg[i]    <= 1'b1;
          end
          if (wthru_reg[i]) begin
            done_reg[i] <= 1'b1;
            cmp_reg[i]  <= 1'b1;
          end
        end
        if (cmp_sel[i]) cmp_reg[i] <= 1'b0;
      end
    end
  end

  // Record line, slot and response
  // A write-through that writes nothing completes with SLVERR.
  always @(posedge clk) begin
    for (i = 0; i < WBUFS; i = i + 1) begin
      if (alloc_sel[i]) begin
        line_reg[i] <= tp_wb_alloc_line;
        slot_reg[i] <= tp_wb_alloc_slot;
      end
      if (data_sel[i]) words_reg[i] <= dt_wb_words;
      if (b_sel[i]) bresp_reg[i] <= b_resp_reg;
      if (drop_sel[i] || refuse_sel[i]) bresp_reg[i] <= `AKG_RESP_SLVERR;
    end
  end

  // Precompute the next free entry
  // The entries left busy are formed for each outcome of this cycle's late completion take and
  // allocation, and those two valids pick among them at the end. Both indexes come early.
  wire [WBUFS-1:0] base_busy = valid_reg & ~(({WBUFS{b_free}} & b_sel) | (drop_sel & ~wthru_reg));
  wire [WBUFS-1:0] taken_one = {{(WBUFS - 1) {1'b0}}, 1'b1} << cmp_idx_reg;
  wire [WBUFS-1:0] alloc_one = {{(WBUFS - 1) {1'b0}}, 1'b1} << tp_wb_alloc_idx;
  wire [WBUFS-1:0] busy_taken = base_busy & ~taken_one;
  wire [WBUFS-1:0] busy_alloc = base_busy | alloc_one;
  wire [WBUFS-1:0] busy_taken_alloc = busy_taken | alloc_one;
  wire free_kept = !(&base_busy);
  wire free_taken = !(&busy_taken);
  wire free_kept_alloc = !(&busy_alloc);
  wire free_taken_alloc = !(&busy_taken_alloc);

  always @(*) begin
    if (tp_wb_alloc_valid)
      free_idx_next = cmp_taken ? lowest(~busy_taken_alloc) : lowest(~busy_alloc);
    else free_idx_next = cmp_taken ? lowest(~busy_taken) : lowest(~base_busy);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
      free_idx_reg   <= {WBUF_W{1'b0}};
    end else begin
      free_valid_reg <= tp_wb_alloc_valid ? (cmp_taken ? free_taken_alloc : free_kept_alloc) :
          (cmp_taken ? free_taken : free_kept);
      free_idx_reg   <= free_idx_next;
    end
  end

  // Match the T1 line
  // A poisoned or strobed line is not offered for forwarding, because the forward port carries
  // no error and a strobed entry holds only part of the line. The read replays until the entry
  // frees and then misses to memory.
  always @(*) begin
    cam_idx = {WBUF_W{1'b0}};
    cam_fwd = 1'b0;
    for (i = 0; i < WBUFS; i = i + 1) begin
      cam_hit[i] = valid_reg[i] && (line_reg[i] == tp_t1_line);
      if (cam_hit[i]) begin
        cam_idx = cam_idx | i[WBUF_W-1:0];
        cam_fwd = cam_fwd | (!wthru_reg[i] && arrived_reg[i] && !poison_reg[i] && (&words_reg[i]));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_hit_reg <= 1'b0;
      t2_idx_reg <= {WBUF_W{1'b0}};
      t2_fwd_reg <= 1'b0;
    end else begin
      t2_hit_reg <= tp_t1_valid && (|cam_hit);
      t2_idx_reg <= cam_idx;
      t2_fwd_reg <= tp_t1_valid && cam_fwd;
    end
  end

  // Hold fetches behind writes
  // The MSHR's registered take picks its fetch line, and the ready depends on
  // the compare in the same cycle. Both candidate lines are therefore
  // compared, and the take selects only between the two results.
  always @(*) begin
    for (i = 0; i < WBUFS; i = i + 1) begin
      taken_match[i] = valid_reg[i] && !done_reg[i] && (line_reg[i] == ms_fetch_taken_line);
      kept_match[i]  = valid_reg[i] && !done_reg[i] && (line_reg[i] == ms_fetch_kept_line);
    end
  end

  assign fetch_hazard = ms_fetch_taken ? (|taken_match) : (|kept_match);

  // Issue write addresses in hold order
  akg_wbuf_aw #(
      .WBUFS (WBUFS),
      .WBUF_W(WBUF_W)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .cand_valid(cand_valid),
      .cand_idx(cand_idx),
      .cand_line(cand_line),
      .cand_poison(cand_poison),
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
      .aw_start(aw_start)
  );

  // Read rows round robin
  // An entry is read as soon as its data has arrived, and its address waits for the decode.
  // Rows are held counting reads still in the RAM; a row whose last beat goes out this cycle is
  // counted free, which keeps W beats back to back.
  always @(*) begin
    read_pick = rotate_pick(send_reg, read_last_reg);
  end

  assign hold_used = hold_count + {{HOLD_W{1'b0}}, read1_valid_reg} +
      {{HOLD_W{1'b0}}, read2_valid_reg} - {{HOLD_W{1'b0}}, w_done};
  assign row_wait = (|send_reg) && (hold_used < HOLD_ROWS[HOLD_W:0]);
  assign w_read = row_wait && !dt_wb_rd_valid;

  always @(posedge clk) begin
    if (!rst_n) read_last_reg <= {WBUF_W{1'b0}};
    else if (w_read) read_last_reg <= read_pick;
  end

  // Ask akg_data for a cycle without a forward
  // A forward keeps the port, so a row held off by one is reported here and akg_data asks the tag
  // pipe for an empty cycle. The row and the room in the hold both stay until the row is read.
  always @(posedge clk) begin
    if (!rst_n) rd_wait_reg <= 1'b0;
    else rd_wait_reg <= row_wait && dt_wb_rd_valid;
  end

  // Share the data RAM with forward reads
  assign ram_rd_en = dt_wb_rd_valid || w_read;
  assign ram_rd_addr = dt_wb_rd_valid ? dt_wb_rd_idx : read_pick;

  // Encode arriving data and strobes
  akg_data_row_enc #(
      .WORDS(WORDS)
  ) u_data_enc (
      .data(dt_wb_data),
      .row (data_row_in)
  );

  akg_data_row_enc #(
      .WORDS(1)
  ) u_strb_enc (
      .data(dt_wb_strb),
      .row (strb_row_in)
  );

  // Store entry data
  // The check sits in each RAM's second cycle, in place of its output register. An entry's
  // rows are written once, before it is queued or offered for forwarding, so no read meets
  // the write of its own row.
  akg_ram_1r1w #(
      .DEPTH(WBUFS),
      .WIDTH(DATA_ROW_W),
      .READ_REG(0)
  ) u_data_ram (
      .clk(clk),
      .rd_en(ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(data_row_out),
      .wr_en(dt_wb_valid),
      .wr_addr(dt_wb_idx),
      .wr_data(data_row_in)
  );

  akg_ram_1r1w #(
      .DEPTH(WBUFS),
      .WIDTH(STRB_ROW_W),
      .READ_REG(0)
  ) u_strb_ram (
      .clk(clk),
      .rd_en(w_read),
      .rd_addr(read_pick),
      .rd_data(strb_row_out),
      .wr_en(dt_wb_valid),
      .wr_addr(dt_wb_idx),
      .wr_data(strb_row_in)
  );

  akg_buf_dec #(
      .WORDS(WORDS)
  ) u_data_dec (
      .clk(clk),
      .load(read1_load_reg || fwd1_valid_reg),
      .row(data_row_out),
      .data(row_data),
      .single_error(data_single),
      .double_error(data_double)
  );

  akg_buf_dec #(
      .WORDS(1)
  ) u_strb_dec (
      .clk(clk),
      .load(read1_load_reg),
      .row(strb_row_out),
      .data(row_strb),
      .single_error(strb_single),
      .double_error(strb_double)
  );

  assign wb_dt_rd_data = row_data;
  assign wb_dt_rd_ue = {|data_double[WORDS-1:WORDS/2], |data_double[WORDS/2-1:0]};
  assign wb_dt_rd_wait = rd_wait_reg;

  // Track row reads
  // The check registers load from a kept copy of the first read valid, so that their enables stay
  // off the hold count and the next read.
  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg <= 1'b0;
      read1_load_reg  <= 1'b0;
      read2_valid_reg <= 1'b0;
      fwd1_valid_reg  <= 1'b0;
      fwd2_valid_reg  <= 1'b0;
    end else begin
      read1_valid_reg <= w_read;
      read1_load_reg  <= w_read;
      read2_valid_reg <= read1_valid_reg;
      fwd1_valid_reg  <= dt_wb_rd_valid;
      fwd2_valid_reg  <= fwd1_valid_reg;
    end
  end

  always @(posedge clk) begin
    read1_idx_reg <= read_pick;
    read2_idx_reg <= read1_idx_reg;
    fwd1_idx_reg  <= dt_wb_rd_idx;
    fwd2_idx_reg  <= fwd1_idx_reg;
  end

  // Read the row's write-through flag beside its index
  // The flag is taken a cycle ahead, with an allocation in that cycle followed as the flag itself
  // follows it, so the refusal in the check cycle needs no select by the read index.
  always @(posedge clk) begin
    if (!rst_n) row_wthru_reg <= 1'b0;
    else if (alloc_sel[read1_idx_reg]) row_wthru_reg <= tp_wb_alloc_wthru;
    else row_wthru_reg <= wthru_reg[read1_idx_reg];
  end


  // Hold checked rows and send them on W
  akg_wbuf_wbeat #(
      .WBUFS    (WBUFS),
      .WBUF_W   (WBUF_W),
      .HOLD_ROWS(HOLD_ROWS),
      .HOLD_W   (HOLD_W)
  ) u_wbeat (
      .clk(clk),
      .rst_n(rst_n),
      .row_valid(row_hold),
      .row_idx(read2_idx_reg),
      .row_line(line_reg[read2_idx_reg]),
      .row_poison(row_poison),
      .row_data(row_data),
      .row_strb(row_wthru ? row_strb : row_word_strb),
      .cand_valid(cand_valid),
      .cand_idx(cand_idx),
      .cand_line(cand_line),
      .cand_poison(cand_poison),
      .aw_start(aw_start),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .hold_count(hold_count),
      .w_done(w_done)
  );

  // Offer write-through completions round robin
  assign cmp_taken = cmp_valid_reg && dt_wb_cmp_ready;
  assign cmp_load  = !cmp_valid_reg || dt_wb_cmp_ready;
  assign cmp_start = cmp_load && (|cmp_reg);

  always @(*) begin
    cmp_pick = rotate_pick(cmp_reg, cmp_idx_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
      cmp_idx_reg   <= {WBUF_W{1'b0}};
    end else if (cmp_load) begin
      cmp_valid_reg <= cmp_start;
      if (cmp_start) cmp_idx_reg <= cmp_pick;
    end
  end

  // The slot and response are selected from registers and loaded on the late ready alone. With
  // nothing to offer they load unused values under a clear valid.
  wire [`AKG_SLOT_W-1:0] pick_slot = slot_reg[cmp_pick];
  wire [1:0] pick_resp = bresp_reg[cmp_pick];

  always @(posedge clk) begin
    cmp_slot_reg <= cmp_load ? pick_slot : cmp_slot_reg;
    cmp_resp_reg <= cmp_load ? pick_resp : cmp_resp_reg;
  end


  // Fetch lines
  akg_wbuf_fetch #(
      .MSHRS (MSHRS),
      .MSHR_W(MSHR_W)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .run(run_reg),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(ms_fetch_taken),
      .ms_fetch_taken_line(ms_fetch_taken_line),
      .ms_fetch_kept_line(ms_fetch_kept_line),
      .fetch_hazard(fetch_hazard),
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
      .r_id(m_axi_rid[MSHR_W-1:0]),
      .r_error(m_axi_rresp[1]),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_fill_err_valid(wb_fill_err_valid),
      .wb_fill_err_code(wb_fill_err_code),
      .wb_fill_err_addr(wb_fill_err_addr)
  );

  // Report write response errors
  always @(posedge clk) begin
    if (!rst_n) wr_err_valid_reg <= 1'b0;
    else wr_err_valid_reg <= b_log;
  end

  always @(posedge clk) begin
    if (b_log) begin
      wr_err_code_reg <= b_log_code;
      wr_err_line_reg <= b_line_reg;
    end
  end

  // Report data and strobe RAM errors
  // A read with an uncorrectable word reports that class only. An entry logs its uncorrectable
  // rows once, so a retry or a forward of a row already logged reports nothing.
  assign ram_ue = fwd2_valid_reg ? (|data_double) : row_ue;
  assign ram_ce = fwd2_valid_reg ? (|data_single) : row_ce;
  assign ram_err_idx = fwd2_valid_reg ? fwd2_idx_reg : read2_idx_reg;
  assign ram_log_ue = ram_ue && !logged_reg[ram_err_idx];
  assign ram_err_log = (read2_valid_reg || fwd2_valid_reg) && (ram_log_ue || (!ram_ue && ram_ce));
  assign ram_err_log_sel = {{(WBUFS - 1) {1'b0}}, ram_err_log && ram_ue} << ram_err_idx;

  always @(posedge clk) begin
    if (!rst_n) ram_err_valid_reg <= 1'b0;
    else ram_err_valid_reg <= ram_err_log;
  end

  always @(posedge clk) begin
    ram_err_code_reg <= ram_ue ? `AKG_ERR_WBUF_UE : `AKG_ERR_BUF_CE;
    ram_err_row_reg  <= ram_err_idx;
  end

  // Drive the manager port
  assign m_axi_rready = run_reg;
  assign m_axi_bready = run_reg;

  // Drive the unit ports
  assign wb_ms_r_last = m_axi_rlast;
  assign wb_ms_r_data = m_axi_rdata;
  assign wb_ms_r_resp = m_axi_rresp;
  assign wb_t2_hit = t2_hit_reg;
  assign wb_t2_idx = t2_idx_reg;
  assign wb_t2_fwd = t2_fwd_reg;
  assign wb_free_valid = free_valid_reg;
  assign wb_free_idx = free_idx_reg;
  assign wb_dt_cmp_valid = cmp_valid_reg;
  assign wb_dt_cmp_slot = cmp_slot_reg;
  assign wb_dt_cmp_resp = cmp_resp_reg;
  assign wb_busy = valid_reg;
  assign wb_free_pulse = valid_reg & free_sel;

  // Report failed write-backs
  assign wb_fail_valid = b_free && b_error;
  assign wb_fail_line = b_line_reg;

  // Drive the error sources
  assign wb_wr_err_valid = wr_err_valid_reg;
  assign wb_wr_err_code = wr_err_code_reg;
  assign wb_wr_err_addr = {wr_err_line_reg, 6'b000000};
  assign wb_ram_err_valid = ram_err_valid_reg;
  assign wb_ram_err_code = ram_err_code_reg;
  assign wb_ram_err_addr = {
    {(`AKG_ADDR_W - 12) {1'b0}}, RAM_ID, {(8 - WBUF_W) {1'b0}}, ram_err_row_reg
  };

endmodule
