// Write-back buffer hold rows and W channel
`include "akg_defs.vh"

module akg_wbuf_wbeat #(
    parameter WBUFS     = 16,
    parameter WBUF_W    = $clog2(WBUFS),
    parameter HOLD_ROWS = 4,
    parameter HOLD_W    = $clog2(HOLD_ROWS)
) (
    input wire clk,
    input wire rst_n,
    input wire row_valid,
    input wire [WBUF_W-1:0] row_idx,
    input wire [`AKG_LINE_W-1:0] row_line,
    input wire row_poison,
    input wire [2*`AKG_BEAT_W-1:0] row_data,
    input wire [63:0] row_strb,
    output wire cand_valid,
    output wire [WBUF_W-1:0] cand_idx,
    output wire [`AKG_LINE_W-1:0] cand_line,
    output wire cand_poison,
    input wire aw_start,
    output wire [`AKG_BEAT_W-1:0] m_axi_wdata,
    output wire [31:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    output wire [HOLD_W:0] hold_count,
    output wire w_done
);

  localparam BEAT_W = `AKG_BEAT_W;
  localparam STRB_W = 64;
  localparam LINE_W = `AKG_LINE_W;
  localparam WORDS = 2 * BEAT_W / 64;
  localparam COPIES = WORDS + 2;

  // Held rows
  reg [HOLD_ROWS-1:0] hold_valid_reg;
  reg [HOLD_ROWS-1:0] hold_sent_reg;
  reg [HOLD_W-1:0] hold_head_reg;
  reg [HOLD_W-1:0] hold_tail_reg;
  reg [HOLD_W-1:0] hold_aw_reg;
  reg [HOLD_W:0] hold_count_reg;
  reg hold_beat_reg;
  reg [2*BEAT_W-1:0] hold_data_reg[0:HOLD_ROWS-1];
  reg [STRB_W-1:0] hold_strb_reg[0:HOLD_ROWS-1];
  reg [WBUF_W-1:0] hold_idx_reg[0:HOLD_ROWS-1];
  reg [LINE_W-1:0] hold_line_reg[0:HOLD_ROWS-1];
  reg [HOLD_ROWS-1:0] hold_poison_reg;
  (* keep *) reg [COPIES*HOLD_ROWS-1:0] tail_sel_reg;
  wire w_take;
  integer row;
  integer word;
  integer copy;

  assign w_take = m_axi_wvalid && m_axi_wready;
  assign w_done = w_take && hold_beat_reg;
  assign hold_count = hold_count_reg;

  // Track held rows and their addresses
  // A row's address goes out in hold order, so W beats follow the AW order. The beats do not wait
  // for AWREADY, because a manager must never wait for it before asserting WVALID.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= {HOLD_ROWS{1'b0}};
      hold_sent_reg  <= {HOLD_ROWS{1'b0}};
      hold_head_reg  <= {HOLD_W{1'b0}};
      hold_tail_reg  <= {HOLD_W{1'b0}};
      hold_aw_reg    <= {HOLD_W{1'b0}};
      hold_count_reg <= {(HOLD_W + 1) {1'b0}};
      hold_beat_reg  <= 1'b0;
    end else begin
      if (row_valid) begin
        hold_valid_reg[hold_tail_reg] <= 1'b1;
        hold_sent_reg[hold_tail_reg]  <= 1'b0;
        hold_tail_reg <= hold_tail_reg + 1'b1;
      end
      if (aw_start) begin
        hold_sent_reg[hold_aw_reg] <= 1'b1;
        hold_aw_reg <= hold_aw_reg + 1'b1;
      end
      if (w_take) hold_beat_reg <= !hold_beat_reg;
      if (w_done) begin
        hold_valid_reg[hold_head_reg] <= 1'b0;
        hold_head_reg <= hold_head_reg + 1'b1;
      end
      hold_count_reg <= hold_count_reg + {{HOLD_W{1'b0}}, row_valid} - {{HOLD_W{1'b0}}, w_done};
    end
  end

  // Keep one-hot copies of the tail for the row writes
  // The late row valid writes a whole held row. Each 64-bit word of the data, the strobes and the
  // address fields take their own copy, so the valid meets each copy in one gate and no net loads
  // more than a word of a row. The copies are marked keep so that synthesis does not join them.
  always @(posedge clk) begin
    for (copy = 0; copy < COPIES; copy = copy + 1) begin
      if (!rst_n) tail_sel_reg[copy*HOLD_ROWS+:HOLD_ROWS] <= {{(HOLD_ROWS - 1) {1'b0}}, 1'b1};
      else if (row_valid)
        tail_sel_reg[copy*HOLD_ROWS+:HOLD_ROWS] <= {
          tail_sel_reg[copy*HOLD_ROWS+:HOLD_ROWS-1], tail_sel_reg[copy*HOLD_ROWS+HOLD_ROWS-1]
        };
    end
  end

  // Write the row at the tail
  always @(posedge clk) begin
    for (row = 0; row < HOLD_ROWS; row = row + 1) begin
      for (word = 0; word < WORDS; word = word + 1) begin
        if (row_valid && tail_sel_reg[word*HOLD_ROWS+row])
          hold_data_reg[row][64*word+:64] <= row_data[64*word+:64];
      end
      if (row_valid && tail_sel_reg[WORDS*HOLD_ROWS+row]) hold_strb_reg[row] <= row_strb;
      if (row_valid && tail_sel_reg[(WORDS+1)*HOLD_ROWS+row]) begin
        hold_idx_reg[row] <= row_idx;
        hold_line_reg[row] <= row_line;
        hold_poison_reg[row] <= row_poison;
      end
    end
  end

  // Offer the oldest row without an address
  assign cand_valid = hold_valid_reg[hold_aw_reg] && !hold_sent_reg[hold_aw_reg];
  assign cand_idx = hold_idx_reg[hold_aw_reg];
  assign cand_line = hold_line_reg[hold_aw_reg];
  assign cand_poison = hold_poison_reg[hold_aw_reg];

  // Send the head row's beats once its address is out
  assign m_axi_wdata = hold_beat_reg ? hold_data_reg[hold_head_reg][BEAT_W+:BEAT_W] :
      hold_data_reg[hold_head_reg][0+:BEAT_W];
  assign m_axi_wstrb = hold_beat_reg ? hold_strb_reg[hold_head_reg][32+:32] :
      hold_strb_reg[hold_head_reg][0+:32];
  assign m_axi_wlast = hold_beat_reg;
  assign m_axi_wvalid = hold_valid_reg[hold_head_reg] && hold_sent_reg[hold_head_reg];

endmodule
