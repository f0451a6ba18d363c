// Write-back buffer fetch channel
`include "akg_defs.vh"

module akg_wbuf_fetch #(
    parameter MSHRS  = 32,
    parameter MSHR_W = $clog2(MSHRS)
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire ms_fetch_valid,
    input wire [MSHR_W-1:0] ms_fetch_idx,
    input wire ms_fetch_taken,
    input wire [`AKG_LINE_W-1:0] ms_fetch_taken_line,
    input wire [`AKG_LINE_W-1:0] ms_fetch_kept_line,
    input wire fetch_hazard,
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
    input wire [MSHR_W-1:0] r_id,
    input wire r_error,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire wb_fetch_ready,
    output wire wb_ms_r_valid,
    output wire [MSHR_W-1:0] wb_ms_r_idx,
    output wire wb_fill_err_valid,
    output wire [`AKG_ERR_W-1:0] wb_fill_err_code,
    output wire [`AKG_ADDR_W-1:0] wb_fill_err_addr
);

  localparam LINE_W = `AKG_LINE_W;
  localparam [7:0] AXLEN_LINE = 8'd1;
  localparam [2:0] AXSIZE_BEAT = 3'd5;
  localparam [3:0] AXCACHE_MODIFIABLE = 4'b0011;

  // Read address channel
  reg ar_valid_reg;
  reg [MSHR_W-1:0] ar_id_reg;
  reg [LINE_W-1:0] ar_line_reg;
  wire [LINE_W-1:0] fetch_line;
  wire ar_load;
  wire ar_take;

  // Failed fetches
  reg [MSHRS-1:0] beat_fail_reg;
  reg fail1_valid_reg;
  reg fail2_valid_reg;
  wire r_take;
  wire [MSHR_W-1:0] r_idx;
  wire r_fail;
  wire [LINE_W-1:0] fail_line;

  // Issue fetches that no write holds back
  assign fetch_line = ms_fetch_taken ? ms_fetch_taken_line : ms_fetch_kept_line;
  assign ar_load = !ar_valid_reg || m_axi_arready;
  assign ar_take = run && ar_load && !fetch_hazard;

  always @(posedge clk) begin
    if (!rst_n) ar_valid_reg <= 1'b0;
    else if (ar_load) ar_valid_reg <= ar_take && ms_fetch_valid;
  end

  // Load the address whenever the register is free
  // A fetch held by a write leaves ARVALID low, so its copy is never used, and the hazard
  // drives only the valid and the ready.
  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= ms_fetch_idx;
      ar_line_reg <= fetch_line;
    end
  end

  // Track failed fetches
  // Both beats of a fetch are checked and one error is logged per fetch. The line is read
  // back from a table written at the AR handshake.
  assign r_take = m_axi_rvalid && run;
  assign r_idx  = r_id;
  assign r_fail = r_take && m_axi_rlast && (r_error || beat_fail_reg[r_idx]);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_fail_reg   <= {MSHRS{1'b0}};
      fail1_valid_reg <= 1'b0;
      fail2_valid_reg <= 1'b0;
    end else begin
      if (r_take) beat_fail_reg[r_idx] <= !m_axi_rlast && r_error;
      fail1_valid_reg <= r_fail;
      fail2_valid_reg <= fail1_valid_reg;
    end
  end

  akg_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_W)
  ) u_fetch_table (
      .clk(clk),
      .rd_en(r_fail),
      .rd_addr(r_idx),
      .rd_data(fail_line),
      .wr_en(ar_valid_reg && m_axi_arready),
      .wr_addr(ar_id_reg),
      .wr_data(ar_line_reg)
  );

  // Drive the read channels
  assign m_axi_arid = {{(`AKG_MID_W - MSHR_W) {1'b0}}, ar_id_reg};
  assign m_axi_araddr = {ar_line_reg, 6'b000000};
  assign m_axi_arlen = AXLEN_LINE;
  assign m_axi_arsize = AXSIZE_BEAT;
  assign m_axi_arburst = `AKG_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AXCACHE_MODIFIABLE;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arqos = 4'b0000;
  assign m_axi_arvalid = ar_valid_reg;
  assign wb_fetch_ready = ar_take;
  assign wb_ms_r_valid = r_take;
  assign wb_ms_r_idx = r_idx;
  assign wb_fill_err_valid = fail2_valid_reg;
  assign wb_fill_err_code = `AKG_ERR_FILL;
  assign wb_fill_err_addr = {fail_line, 6'b000000};

endmodule
