// Write-back buffer W channel
`include "akg_defs.vh"

module akg_wbuf_wbeat (
    input wire clk,
    input wire rst_n,
    input wire row_valid,
    input wire [2*`AKG_BEAT_W-1:0] row_data,
    input wire [63:0] row_strb,
    input wire row_blank,
    input wire row_wthru,
    output wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [1:0] hold_valid,
    output wire w_done
);

  localparam BEAT_W = `AKG_BEAT_W;
  localparam STRB_W = 64;

  // Held rows
  reg [1:0] hold_valid_reg;
  reg hold_head_reg;
  reg hold_tail_reg;
  reg hold_beat_reg;
  reg [2*BEAT_W-1:0] hold_data_reg[0:1];
  reg [STRB_W-1:0] hold_strb_reg[0:1];
  wire w_take;

  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_done = w_take && hold_beat_reg;
  assign hold_valid = hold_valid_reg;

  // Hold checked rows and send their beats
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 2'b00;
      hold_head_reg  <= 1'b0;
      hold_tail_reg  <= 1'b0;
      hold_beat_reg  <= 1'b0;
    end else begin
      if (row_valid) begin
        hold_valid_reg[hold_tail_reg] <= 1'b1;
        hold_tail_reg <= !hold_tail_reg;
      end
      if (w_take) hold_beat_reg <= !hold_beat_reg;
      if (w_done) begin
        hold_valid_reg[hold_head_reg] <= 1'b0;
        hold_head_reg <= !hold_head_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (row_valid) begin
      hold_data_reg[hold_tail_reg] <= row_data;
      hold_strb_reg[hold_tail_reg] <= row_blank ? {STRB_W{1'b0}} :
          (row_wthru ? row_strb : {STRB_W{1'b1}});
    end
  end

  // Send the head row's beats
  assign m_axi_wdata   = hold_beat_reg ? hold_data_reg[hold_head_reg][BEAT_W+:BEAT_W] :
      hold_data_reg[hold_head_reg][0+:BEAT_W];
  assign m_axi_wstrb   = hold_beat_reg ? hold_strb_reg[hold_head_reg][32+:32] :
      hold_strb_reg[hold_head_reg][0+:32];
  assign m_axi_wlast = hold_beat_reg;
  assign m_axi_wvalid = hold_valid_reg[hold_head_reg];

endmodule
