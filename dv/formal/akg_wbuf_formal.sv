// Write-back progress proof harness
`include "akg_defs.vh"

module akg_wbuf_formal #(
    parameter MSHRS = 4,
    parameter WBUFS = 2,
    parameter READY_WAIT = 2,
    parameter FREE_WAIT = 6,
    parameter ROW_BOUND = 7,
    parameter AW_BOUND = 22,
    parameter W_BOUND = 25
) (
    input wire clk,
    input wire alloc_valid,
    input wire alloc_wthru,
    input wire [`AKG_LINE_W-1:0] alloc_line,
    input wire [`AKG_SLOT_W-1:0] alloc_slot,
    input wire dt_wb_valid,
    input wire [$clog2(WBUFS)-1:0] dt_wb_idx,
    input wire dt_wb_poison,
    input wire [7:0] dt_wb_words,
    input wire dt_wb_rd_valid,
    input wire [$clog2(WBUFS)-1:0] dt_wb_rd_idx,
    input wire dt_wb_cmp_ready,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [`AKG_MID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire [$clog2(WBUFS)-1:0] watch_wbuf
);

  localparam WBUF_W = $clog2(WBUFS);
  localparam MSHR_W = $clog2(MSHRS);

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  wire wb_free_valid;
  wire [WBUF_W-1:0] wb_free_idx;
  wire [`AKG_MID_W-1:0] m_axi_awid;
  wire m_axi_awvalid;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire wb_dt_rd_wait;

  akg_wbuf #(
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_wbuf (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(),
      .m_axi_araddr(),
      .m_axi_arlen(),
      .m_axi_arsize(),
      .m_axi_arburst(),
      .m_axi_arlock(),
      .m_axi_arcache(),
      .m_axi_arprot(),
      .m_axi_arqos(),
      .m_axi_arvalid(),
      .m_axi_arready(1'b1),
      .m_axi_rid({`AKG_MID_W{1'b0}}),
      .m_axi_rdata({`AKG_BEAT_W{1'b0}}),
      .m_axi_rresp(2'b00),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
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
      .tp_t1_valid(1'b0),
      .tp_t1_line({`AKG_LINE_W{1'b0}}),
      .ms_fetch_valid(1'b0),
      .ms_fetch_idx({MSHR_W{1'b0}}),
      .ms_fetch_taken(1'b0),
      .ms_fetch_taken_line({`AKG_LINE_W{1'b0}}),
      .ms_fetch_kept_line({`AKG_LINE_W{1'b0}}),
      .wb_fetch_ready(),
      .wb_ms_r_valid(),
      .wb_ms_r_idx(),
      .wb_ms_r_last(),
      .wb_ms_r_data(),
      .wb_ms_r_resp(),
      .wb_t2_hit(),
      .wb_t2_idx(),
      .wb_t2_fwd(),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .tp_wb_alloc_valid(alloc_valid),
      .tp_wb_alloc_idx(wb_free_idx),
      .tp_wb_alloc_line(alloc_line),
      .tp_wb_alloc_wthru(alloc_wthru),
      .tp_wb_alloc_slot(alloc_slot),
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
      .wb_dt_rd_wait(wb_dt_rd_wait),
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

  // Track write bursts for legal B responses
  reg [WBUFS-1:0] aw_open_reg;
  reg [WBUFS-1:0] w_done_reg;
  reg [WBUF_W-1:0] aw_order_reg[0:WBUFS-1];
  reg [WBUF_W:0] aw_count_reg;
  wire [WBUF_W-1:0] b_idx = m_axi_bid[WBUF_W-1:0];
  wire [WBUF_W-1:0] aw_idx = m_axi_awid[WBUF_W-1:0];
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
      aw_open_reg <= {WBUFS{1'b0}};
      w_done_reg <= {WBUFS{1'b0}};
      aw_count_reg <= {(WBUF_W + 1) {1'b0}};
    end else begin
      if (m_axi_bvalid) begin
        aw_open_reg[b_idx] <= 1'b0;
        w_done_reg[b_idx]  <= 1'b0;
      end
      if (w_end) w_done_reg[w_owner] <= 1'b1;
      if (aw_hs) aw_open_reg[aw_idx] <= 1'b1;
      aw_count_reg <= aw_count_reg + {{WBUF_W{1'b0}}, aw_new} - {{WBUF_W{1'b0}}, w_end};
    end
  end

  always @(posedge clk) begin
    if (w_end) begin
      for (m = 0; m < WBUFS - 1; m = m + 1) aw_order_reg[m] <= aw_order_reg[m+1];
      if (aw_new) aw_order_reg[aw_count_reg-1] <= aw_idx;
    end else if (aw_new) aw_order_reg[aw_count_reg] <= aw_idx;
  end

  // Count stalls on the fair channels
  // Forwards come in any number while no row waits. Once the unit reports a waiting row, akg_data
  // leaves a cycle without a forward within FREE_WAIT cycles through its hold request.
  reg [3:0] aw_wait_reg;
  reg [3:0] w_wait_reg;
  reg [3:0] fwd_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_reg <= 4'd0;
      w_wait_reg <= 4'd0;
      fwd_run_reg <= 4'd0;
    end else begin
      aw_wait_reg <= (m_axi_awvalid && !m_axi_awready) ? aw_wait_reg + 4'd1 : 4'd0;
      w_wait_reg <= (m_axi_wvalid && !m_axi_wready) ? w_wait_reg + 4'd1 : 4'd0;
      fwd_run_reg <= (dt_wb_rd_valid && (wb_dt_rd_wait || fwd_run_reg != 4'd0)) ?
          fwd_run_reg + 4'd1 : 4'd0;
    end
  end

  // Tag pipe, data array and memory rules
  always @* begin
    if (rst_n) begin
      if (alloc_valid) assume (wb_free_valid);
      if (dt_wb_valid) assume (u_wbuf.valid_reg[dt_wb_idx] && !u_wbuf.arrived_reg[dt_wb_idx]);
      if (dt_wb_valid) assume (dt_wb_words != 8'h00);
      if (m_axi_bvalid) assume (m_axi_bid < WBUFS && aw_open_reg[b_idx] && w_done_reg[b_idx]);
      if (aw_wait_reg == READY_WAIT) assume (m_axi_awready);
      if (w_wait_reg == READY_WAIT) assume (m_axi_wready);
      if (fwd_run_reg == FREE_WAIT) assume (!dt_wb_rd_valid);
    end
  end

  // Follow one entry from its data, or its retry, to its last W beat
  reg [WBUF_W-1:0] watch_reg;
  reg aw_pending_reg;
  reg w_pending_reg;
  reg [5:0] age_reg;
  wire start = (dt_wb_valid && dt_wb_idx == watch_reg) || (u_wbuf.b_retry && u_wbuf.b_idx == watch_reg);

  always @(posedge clk) watch_reg <= watch_wbuf;

  always @* if (rst_n) assume (watch_wbuf == watch_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pending_reg <= 1'b0;
      w_pending_reg <= 1'b0;
      age_reg <= 6'd0;
    end else begin
      if (start) begin
        aw_pending_reg <= 1'b1;
        w_pending_reg <= 1'b1;
        age_reg <= 6'd0;
      end else if (age_reg != 6'h3f) age_reg <= age_reg + 6'd1;
      if (aw_hs && aw_idx == watch_reg) aw_pending_reg <= 1'b0;
      if (w_end && w_owner == watch_reg) w_pending_reg <= 1'b0;
    end
  end

  // Count cycles a row waits with room in the hold
  reg [3:0] row_stall_reg;

  always @(posedge clk) begin
    if (!rst_n) row_stall_reg <= 4'd0;
    else if (u_wbuf.row_wait && !u_wbuf.w_read) row_stall_reg <= row_stall_reg + 4'd1;
    else row_stall_reg <= 4'd0;
  end

  // Row read within ROW_BOUND cycles, address within AW_BOUND, last data beat within W_BOUND
  always @* begin
    if (rst_n) begin
      if (u_wbuf.row_wait && !u_wbuf.w_read) assert (row_stall_reg < ROW_BOUND);
      if (aw_pending_reg) assert (age_reg < AW_BOUND);
      if (w_pending_reg) assert (age_reg < W_BOUND);
    end
  end

endmodule
