// Data return port
`include "akg_defs.vh"

module akg_data_ret (
    input wire clk,
    input wire rst_n,

    input wire                      d2_read,
    input wire                      d2_write,
    input wire                      d2_fwd,
    input wire                      d2_resp,
    input wire                      d2_fill,
    input wire                      d2_op_write,
    input wire [               1:0] d2_resp_code,
    input wire [   `AKG_SLOT_W-1:0] d2_slot,
    input wire [               1:0] ue_half,
    input wire                      write_fail,
    input wire [`AKG_LINE_BITS-1:0] corr_line,

    input wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data,
    input wire [               1:0] wb_dt_rd_ue,

    input  wire                      fill_cap,
    input  wire [               2:0] ms_dt_fill_ntgt,
    input  wire [               3:0] ms_dt_fill_tgt_write,
    input  wire [   `AKG_SLOT_W-1:0] fill_first_slot,
    input  wire [               1:0] ms_dt_fill_resp,
    input  wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data,
    input  wire [               7:0] ms_dt_fill_ue,
    output wire                      bypass,

    input  wire                      fill_ret_req,
    input  wire                      fill_ret_write,
    input  wire [   `AKG_SLOT_W-1:0] fill_ret_slot,
    input  wire [               3:0] fill_ret_resp,
    input  wire [`AKG_LINE_BITS-1:0] fill_ret_data,
    output wire                      fill_grant,

    input  wire                   wb_dt_cmp_valid,
    input  wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input  wire [            1:0] wb_dt_cmp_resp,
    output wire                   dt_wb_cmp_ready,

    output wire                      dt_ret_valid,
    output wire                      dt_ret_write,
    output wire [   `AKG_SLOT_W-1:0] dt_ret_slot,
    output wire [               3:0] dt_ret_resp,
    output wire [`AKG_LINE_BITS-1:0] dt_ret_data
);

  // Return a fill's first target early
  // A fill with no write data returns it in the cycle its own slot leaves free, which the fill
  // unit would reach a cycle late.
  wire [3:0] fill_tgt_valid;
  wire fill_bypass;

  assign fill_tgt_valid = {
    ms_dt_fill_ntgt > 3'd3, ms_dt_fill_ntgt > 3'd2, ms_dt_fill_ntgt > 3'd1, ms_dt_fill_ntgt > 3'd0
  };
  assign fill_bypass = fill_cap && (ms_dt_fill_ntgt != 3'd0) &&
      (((ms_dt_fill_tgt_write & fill_tgt_valid) == 4'b0000) ||
       (ms_dt_fill_resp != `AKG_RESP_OKAY));

  // Return the op at D2
  // A write completes before its row lands, because every later op to the row is ordered behind
  // the pending write.
  wire pipe_ret;
  reg pipe_ret_write;
  reg [3:0] pipe_ret_resp;
  wire [`AKG_LINE_BITS-1:0] pipe_ret_data;
  wire [1:0] read_resp_low;
  wire [1:0] read_resp_high;
  wire [1:0] fwd_resp_low;
  wire [1:0] fwd_resp_high;
  wire [3:0] bypass_resp;
  wire [1:0] fill_bad_half;

  assign pipe_ret = d2_read || d2_write || d2_fwd || d2_resp || fill_bypass;
  assign read_resp_low = ue_half[0] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
  assign read_resp_high = ue_half[1] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
  assign fwd_resp_low = wb_dt_rd_ue[0] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
  assign fwd_resp_high = wb_dt_rd_ue[1] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY;
  assign fill_bad_half = {|ms_dt_fill_ue[7:4], |ms_dt_fill_ue[3:0]};
  assign bypass_resp = (ms_dt_fill_resp != `AKG_RESP_OKAY) ? {ms_dt_fill_resp, ms_dt_fill_resp} :
      {fill_bad_half[1] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY,
       fill_bad_half[0] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY};
  assign pipe_ret_data = d2_fwd ? wb_dt_rd_data : (fill_bypass ? ms_dt_fill_data : corr_line);

  always @* begin
    pipe_ret_write = 1'b0;
    pipe_ret_resp  = {`AKG_RESP_OKAY, `AKG_RESP_OKAY};
    if (d2_read) begin
      pipe_ret_resp = {read_resp_high, read_resp_low};
    end else if (d2_write) begin
      pipe_ret_write = 1'b1;
      if (write_fail) pipe_ret_resp = {`AKG_RESP_SLVERR, `AKG_RESP_SLVERR};
    end else if (d2_resp) begin
      pipe_ret_write = d2_op_write;
      pipe_ret_resp  = {d2_resp_code, d2_resp_code};
    end else if (d2_fwd) begin
      pipe_ret_resp = {fwd_resp_high, fwd_resp_low};
    end else if (fill_bypass) begin
      pipe_ret_write = ms_dt_fill_tgt_write[0];
      pipe_ret_resp  = bypass_resp;
    end
  end

  // Share the spare return cycles
  // A fill's own cycle is never shared, whether or not its first target takes the port, because
  // the bypass decision comes late from the fill descriptor.
  reg  ret_turn_reg;
  wire port_busy;
  wire grant_fill;
  wire grant_cmp;

  assign port_busy = d2_read || d2_write || d2_fwd || d2_resp || d2_fill;
  assign grant_fill = !port_busy && fill_ret_req && (!wb_dt_cmp_valid || !ret_turn_reg);
  assign grant_cmp = !port_busy && wb_dt_cmp_valid && !grant_fill;
  assign dt_wb_cmp_ready = grant_cmp;
  assign fill_grant = grant_fill;
  assign bypass = fill_bypass;

  reg ret_valid_reg;
  reg ret_write_reg;
  reg [`AKG_SLOT_W-1:0] ret_slot_reg;
  reg [3:0] ret_resp_reg;
  reg [`AKG_LINE_BITS-1:0] ret_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
      ret_turn_reg  <= 1'b0;
    end else begin
      ret_valid_reg <= pipe_ret || grant_fill || grant_cmp;
      if (grant_fill) ret_turn_reg <= 1'b1;
      else if (grant_cmp) ret_turn_reg <= 1'b0;
    end
  end

  // Load the return registers in every cycle
  // They are read only with dt_ret_valid, so the late fill grant only selects and never enables.
  always @(posedge clk) begin
    if (pipe_ret) begin
      ret_write_reg <= pipe_ret_write;
      ret_slot_reg  <= fill_bypass ? fill_first_slot : d2_slot;
      ret_resp_reg  <= pipe_ret_resp;
      ret_data_reg  <= pipe_ret_data;
    end else if (grant_fill) begin
      ret_write_reg <= fill_ret_write;
      ret_slot_reg  <= fill_ret_slot;
      ret_resp_reg  <= fill_ret_resp;
      ret_data_reg  <= fill_ret_data;
    end else begin
      ret_write_reg <= 1'b1;
      ret_slot_reg  <= wb_dt_cmp_slot;
      ret_resp_reg  <= {wb_dt_cmp_resp, wb_dt_cmp_resp};
      ret_data_reg  <= fill_ret_data;
    end
  end

  assign dt_ret_valid = ret_valid_reg;
  assign dt_ret_write = ret_write_reg;
  assign dt_ret_slot  = ret_slot_reg;
  assign dt_ret_resp  = ret_resp_reg;
  assign dt_ret_data  = ret_data_reg;

endmodule
