// Tag pipeline counter and error events
`include "akg_defs.vh"

module akg_tagpipe_events (
    input wire clk,
    input wire rst_n,
    input wire access_valid,
    input wire access_hit,
    input wire access_evict,
    input wire access_wback,
    input wire [`AKG_PART_W-1:0] access_part,
    input wire tag_err_valid,
    input wire [`AKG_ERR_W-1:0] tag_err_code,
    input wire [`AKG_ADDR_W-1:0] tag_err_addr,
    input wire state_err_valid,
    input wire [`AKG_ADDR_W-1:0] state_err_addr,
    input wire flt_err_valid,
    input wire [`AKG_ADDR_W-1:0] flt_err_addr,
    output reg tp_evt_valid,
    output reg [`AKG_PART_W-1:0] tp_evt_part,
    output reg tp_evt_hit,
    output reg tp_evt_evict,
    output reg tp_evt_wback,
    output reg tp_tag_err_valid,
    output reg [`AKG_ERR_W-1:0] tp_tag_err_code,
    output reg [`AKG_ADDR_W-1:0] tp_tag_err_addr,
    output reg tp_state_err_valid,
    output wire [`AKG_ERR_W-1:0] tp_state_err_code,
    output reg [`AKG_ADDR_W-1:0] tp_state_err_addr,
    output reg tp_flt_err_valid,
    output wire [`AKG_ERR_W-1:0] tp_flt_err_code,
    output reg [`AKG_ADDR_W-1:0] tp_flt_err_addr
);

  // Register the counter bundle
  always @(posedge clk) begin
    if (!rst_n) begin
      tp_evt_valid <= 1'b0;
      tp_evt_hit   <= 1'b0;
      tp_evt_evict <= 1'b0;
      tp_evt_wback <= 1'b0;
    end else begin
      tp_evt_valid <= access_valid;
      tp_evt_hit   <= access_valid && access_hit;
      tp_evt_evict <= access_valid && access_evict;
      tp_evt_wback <= access_valid && access_wback;
    end
  end

  always @(posedge clk) tp_evt_part <= access_part;

  // Register one event per error source
  always @(posedge clk) begin
    if (!rst_n) begin
      tp_tag_err_valid   <= 1'b0;
      tp_state_err_valid <= 1'b0;
      tp_flt_err_valid   <= 1'b0;
    end else begin
      tp_tag_err_valid   <= tag_err_valid;
      tp_state_err_valid <= state_err_valid;
      tp_flt_err_valid   <= flt_err_valid;
    end
  end

  always @(posedge clk) begin
    tp_tag_err_code   <= tag_err_code;
    tp_tag_err_addr   <= tag_err_addr;
    tp_state_err_addr <= state_err_addr;
    tp_flt_err_addr   <= flt_err_addr;
  end

  assign tp_state_err_code = `AKG_ERR_STATE;
  assign tp_flt_err_code   = `AKG_ERR_FLT_OVF;

endmodule
