// Write-back buffer write address channel
`include "akg_defs.vh"

module akg_wbuf_aw #(
    parameter WBUFS  = 16,
    parameter WBUF_W = $clog2(WBUFS)
) (
    input wire clk,
    input wire rst_n,
    input wire [WBUFS-1:0] send,
    input wire [`AKG_LINE_W-1:0] pick_line,
    input wire pick_poison,
    input wire w_read,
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
    output wire aw_start,
    output reg [WBUF_W-1:0] aw_pick,
    output wire [WBUF_W-1:0] order_head_idx,
    output wire order_nonempty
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

  // Write data order
  reg [WBUF_W-1:0] order_store_reg[0:WBUFS-1];
  reg [WBUF_W-1:0] order_head_reg;
  reg [WBUF_W-1:0] order_tail_reg;
  reg [WBUF_W:0] order_count_reg;
  reg [WBUF_W:0] order_count_next;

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

  // Issue write addresses round robin
  assign aw_load  = !aw_valid_reg || m_axi_awready;
  assign aw_start = aw_load && (|send);

  always @(*) begin
    aw_pick = rotate_pick(send, aw_idx_reg);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      aw_idx_reg   <= {WBUF_W{1'b0}};
    end else if (aw_load) begin
      aw_valid_reg <= aw_start;
      if (aw_start) aw_idx_reg <= aw_pick;
    end
  end

  always @(posedge clk) begin
    if (aw_start) begin
      aw_line_reg   <= pick_line;
      aw_poison_reg <= pick_poison;
    end
  end

  // Queue write data in address order
  assign order_nonempty = (order_count_reg != {(WBUF_W + 1) {1'b0}});
  assign order_head_idx = order_store_reg[order_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg  <= {WBUF_W{1'b0}};
      order_tail_reg  <= {WBUF_W{1'b0}};
      order_count_reg <= {(WBUF_W + 1) {1'b0}};
    end else begin
      if (aw_start) order_tail_reg <= order_tail_reg + 1'b1;
      if (w_read) order_head_reg <= order_head_reg + 1'b1;
      order_count_reg <= order_count_next;
    end
  end

  // Count queued writes
  // The row read decision arrives late, so both sums are formed first and it only selects.
  always @(*) begin
    if (aw_start) order_count_next = w_read ? order_count_reg : order_count_reg + 1'b1;
    else order_count_next = w_read ? order_count_reg - 1'b1 : order_count_reg;
  end

  always @(posedge clk) begin
    if (aw_start) order_store_reg[order_tail_reg] <= aw_pick;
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
