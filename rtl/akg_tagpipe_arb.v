// Tag pipeline T0 arbitration

module akg_tagpipe_arb #(
    parameter HOLD_W = 4,
    parameter DT_HOLD_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire init_done,
    input wire t4_tag_write,
    input wire fe_op_valid,
    input wire ms_fill_valid,
    input wire fill_room,
    input wire rg_mt_valid,
    input wire dt_rt_valid,
    input wire sys_in_flight,
    input wire t4_fill,
    input wire [2:0] ms_cmt_ntgt,
    input wire write_hit_commit,
    input wire dt_hold_req,
    output wire grant_fill,
    output wire grant_front,
    output wire grant_sys,
    output wire grant_step,
    output wire grant_retire,
    output wire sys_first,
    output wire fill_recent
);

  localparam TURN_W = 2;
  localparam [TURN_W-1:0] TURN_LAST = {TURN_W{1'b1}};

  reg [HOLD_W-1:0] fill_hold_reg;
  reg [HOLD_W-1:0] fill_hold_next;
  reg write_hold_reg;
  reg [DT_HOLD_W-1:0] dt_hold_reg;
  reg [DT_HOLD_W-1:0] dt_hold_next;
  reg [1:0] fill_done_reg;
  reg [TURN_W-1:0] sys_wait_reg;
  reg sys_turn_reg;
  wire sys_valid;
  wire fill_valid;
  wire hold;

  // Grant one op
  // A system op waits while another is in T1 to T3, so no system op has to
  // see another's tag write. It goes ahead of front ops when no front op
  // waits, or once the front has won three arbitrations over it.
  assign hold = !init_done || t4_tag_write || (fill_hold_reg != {HOLD_W{1'b0}}) ||
      write_hold_reg || (dt_hold_reg != {DT_HOLD_W{1'b0}});
  assign sys_valid = (dt_rt_valid || rg_mt_valid) && !sys_in_flight;
  assign sys_first = sys_valid && (sys_turn_reg || !fe_op_valid);

  // Hold fills while akg_data has no room for the retires they may raise
  // Other ops still take T0, so the retire queue keeps draining.
  assign fill_valid = ms_fill_valid && fill_room;
  assign grant_fill = fill_valid && !hold;
  assign grant_sys = sys_first && !hold && !fill_valid;
  assign grant_retire = grant_sys && dt_rt_valid;
  assign grant_step = grant_sys && !dt_rt_valid;
  assign grant_front = fe_op_valid && !hold && !fill_valid && !sys_first;

  // Count the arbitrations a waiting system op lost
  always @(posedge clk) begin
    if (!rst_n) begin
      sys_wait_reg <= {TURN_W{1'b0}};
      sys_turn_reg <= 1'b0;
    end else if (grant_sys) begin
      sys_wait_reg <= {TURN_W{1'b0}};
      sys_turn_reg <= 1'b0;
    end else if (grant_front && sys_valid && (sys_wait_reg != TURN_LAST)) begin
      sys_wait_reg <= sys_wait_reg + 1'b1;
      sys_turn_reg <= (sys_wait_reg + 1'b1) == TURN_LAST;
    end
  end

  // Count bubbles owed after fills and to akg_data
  always @* begin
    fill_hold_next = fill_hold_reg;
    if (fill_hold_reg != {HOLD_W{1'b0}}) fill_hold_next = fill_hold_next - 1'b1;
    if (t4_fill && (ms_cmt_ntgt > 3'd1))
      fill_hold_next = fill_hold_next + {{(HOLD_W - 3) {1'b0}}, ms_cmt_ntgt - 3'd1};

    dt_hold_next = dt_hold_reg;
    if ((dt_hold_reg != {DT_HOLD_W{1'b0}}) && (fill_hold_reg == {HOLD_W{1'b0}}) && !write_hold_reg)
      dt_hold_next = dt_hold_next - 1'b1;
    if (dt_hold_req && (dt_hold_next != {DT_HOLD_W{1'b1}})) dt_hold_next = dt_hold_next + 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_hold_reg  <= {HOLD_W{1'b0}};
      write_hold_reg <= 1'b0;
      dt_hold_reg    <= {DT_HOLD_W{1'b0}};
      fill_done_reg  <= 2'b00;
    end else begin
      fill_hold_reg  <= fill_hold_next;
      write_hold_reg <= write_hit_commit;
      dt_hold_reg    <= dt_hold_next;
      fill_done_reg  <= {fill_done_reg[0], t4_fill};
    end
  end

  assign fill_recent = |fill_done_reg;

endmodule
