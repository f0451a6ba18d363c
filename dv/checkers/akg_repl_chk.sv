// Replacement state checker
module akg_repl_chk #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter GROUPS = WAYS / 4,
    parameter STATE_W = 2 * WAYS + ((GROUPS > 1) ? $clog2(GROUPS) : 1) + 1
) (
    input wire               clk,
    input wire               rst_n,
    input wire               tp_rp_rd_valid,
    input wire [ GROUPS-1:0] tp_rp_t3_group_mask,
    input wire [   WAYS-1:0] tp_rp_t3_rsv,
    input wire               rp_t3_victim_valid,
    input wire [  WAY_W-1:0] rp_t3_victim_way,
    input wire               rp_t3_err,
    input wire               tp_rp_upd_valid,
    input wire               tp_rp_upd_alloc,
    input wire               rp_init_done,
    input wire               t3_valid,
    input wire [   WAYS-1:0] eff_bottom,
    input wire [   WAYS-1:0] tp_rp_t3_dirty,
    input wire               rp_t3_victim_dirty,
    input wire               t4_valid,
    input wire [ 2*WAYS-1:0] t4_pos,
    input wire [   WAYS-1:0] t4_bottom_copy,
    input wire [   WAYS-1:0] t4_second_copy,
    input wire               ram_wr_en,
    input wire [STATE_W-1:0] ram_wr_data
);

  localparam GROUP_SIZE = 4;

  // Check each group of a written row
  reg wr_perm_ok;
  reg [GROUP_SIZE-1:0] seen;
  integer g;
  integer i;

  always @* begin
    wr_perm_ok = 1'b1;
    for (g = 0; g < GROUPS; g = g + 1) begin
      seen = {GROUP_SIZE{1'b0}};
      for (i = 0; i < GROUP_SIZE; i = i + 1) seen[ram_wr_data[2*(GROUP_SIZE*g+i)+:2]] = 1'b1;
      if (seen != {GROUP_SIZE{1'b1}}) wr_perm_ok = 1'b0;
    end
  end

  // Find the groups open at T3
  reg [GROUPS-1:0] open_group;
  integer o;

  always @* begin
    for (o = 0; o < GROUPS; o = o + 1)
    open_group[o] = tp_rp_t3_group_mask[o] &&
        !(|(tp_rp_t3_rsv[GROUP_SIZE*o+:GROUP_SIZE] & eff_bottom[GROUP_SIZE*o+:GROUP_SIZE]));
  end

  wire [WAY_W-3:0] victim_group = rp_t3_victim_way[WAY_W-1:2];
  wire [GROUP_SIZE-1:0] group_bottom = eff_bottom[GROUP_SIZE*victim_group+:GROUP_SIZE];

  // Keep every written row a permutation with even parity
  a_wr_perm :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> wr_perm_ok);

  a_wr_parity :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en |-> !(^ram_wr_data));

  // Exactly one bottom way per group at T3
  a_one_bottom :
  assert property (@(posedge clk) disable iff (!rst_n) t3_valid |-> eff_bottom_onehot(eff_bottom));

  // Victim is the bottom of a permitted, unreserved group
  a_victim_bottom :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_t3_victim_valid |-> group_bottom[rp_t3_victim_way[1:0]] &&
      tp_rp_t3_group_mask[victim_group] && !tp_rp_t3_rsv[rp_t3_victim_way]);

  a_victim_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && !rp_t3_victim_valid |-> open_group == {GROUPS{1'b0}});

  // The dirty flag carried through the victim search is the victim way's own
  a_victim_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_t3_victim_valid |-> rp_t3_victim_dirty == tp_rp_t3_dirty[rp_t3_victim_way]);

  // The registered T4 bottom and second ways match the T4 positions
  a_t4_bottom_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      t4_valid |-> t4_bottom_copy == ways_at_pos(t4_pos, 2'd0) &&
      t4_second_copy == ways_at_pos(t4_pos, 2'd1));

  a_victim_t3 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_t3_victim_valid |-> t3_valid);

  a_err_t3 :
  assert property (@(posedge clk) disable iff (!rst_n) rp_t3_err |-> t3_valid);

  // Hold the walk result
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rp_init_done |=> rp_init_done);

  // Tag pipe side: no op before the walk ends, updates only for ops read at T0
  a_no_op_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) tp_rp_rd_valid |-> rp_init_done);

  a_upd_has_op :
  assert property (@(posedge clk) disable iff (!rst_n) tp_rp_upd_valid |-> $past(
      tp_rp_rd_valid, 4
  ));

  a_alloc_has_victim :
  assert property (@(posedge clk) disable iff (!rst_n) tp_rp_upd_valid && tp_rp_upd_alloc |-> $past(
      rp_t3_victim_valid
  ));

  // Mark the ways at one position
  function automatic [WAYS-1:0] ways_at_pos(input [2*WAYS-1:0] pos, input [1:0] at);
    for (int w = 0; w < WAYS; w++) ways_at_pos[w] = pos[2*w+:2] == at;
  endfunction

  // Accept zero or one bottom per group
  function automatic eff_bottom_onehot(input [WAYS-1:0] bottom);
    integer b;
    begin
      eff_bottom_onehot = 1'b1;
      for (b = 0; b < GROUPS; b = b + 1)
      if (!$onehot(bottom[GROUP_SIZE*b+:GROUP_SIZE])) eff_bottom_onehot = 1'b0;
    end
  endfunction

endmodule
