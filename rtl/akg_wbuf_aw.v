// Write-back buffer write address channel
`include "akg_defs.vh"

module akg_wbuf_aw #(
    parameter WBUFS  = 16,
    parameter WBUF_W = $clog2(WBUFS)
) (
    input wire clk,
    input wire rst_n,
    input wire cand_valid,
    input wire [WBUF_W-1:0] cand_idx,
    input wire [`AKG_LINE_W-1:0] cand_line,
    input wire cand_poison,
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
    output wire aw_start
);

  localparam LINE_W = `AKG_LINE_W;
  localparam [7:0] AXLEN_LINE = 8'd1;
  localparam [2:0] AXSIZE_BEAT = 3'd5;
  localparam [3:0] AXCACHE_MODIFIABLE = 4'b0011;

  // Write address channel
  reg aw_valid_reg;
  reg [WBUF_W-1:0] aw_idx_reg;
  reg [LINE_W-1:0] aw_line_reg;
  reg aw_poison_reg;
  wire aw_load;

  // Issue the oldest held row's address
  assign aw_load  = !aw_valid_reg || m_axi_awready;
  assign aw_start = aw_load && cand_valid;

  always @(posedge clk) begin
    if (!rst_n) aw_valid_reg <= 1'b0;
    else if (aw_load) aw_valid_reg <= cand_valid;
  end

  always @(posedge clk) begin
    if (aw_start) begin
      aw_idx_reg    <= cand_idx;
      aw_line_reg   <= cand_line;
      aw_poison_reg <= cand_poison;
    end
  end

  // Drive the write address channel
  assign m_axi_awid = {{(`AKG_MID_W - WBUF_W) {1'b0}}, aw_idx_reg};
  assign m_axi_awaddr = {aw_line_reg, 6'b000000};
  assign m_axi_awlen = AXLEN_LINE;
  assign m_axi_awsize = AXSIZE_BEAT;
  assign m_axi_awburst = `AKG_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = AXCACHE_MODIFIABLE;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awqos = 4'b0000;
  assign m_axi_awuser = aw_poison_reg;
  assign m_axi_awvalid = aw_valid_reg;

endmodule
