// Replacement state proof harness
module akg_repl_formal #(
    parameter WAYS = 8,
    parameter SETS = 4
) (
    input wire clk,
    input wire rd_valid,
    input wire [$clog2(SETS)-1:0] rd_set,
    input wire [WAYS/4-1:0] group_mask,
    input wire [WAYS-1:0] rsv,
    input wire [WAYS-1:0] dirty,
    input wire upd_valid,
    input wire upd_promote,
    input wire [$clog2(WAYS)-1:0] upd_way,
    input wire upd_alloc
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam GROUPS = WAYS / 4;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam POS_BITS = 2 * WAYS;
  localparam LOGIC_W = POS_BITS + GROUP_W;
  localparam STATE_W = LOGIC_W + 1;

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  wire victim_valid;
  wire [WAY_W-1:0] victim_way;
  wire victim_dirty;
  wire state_err;
  wire init_done;

  akg_repl #(
      .WAYS(WAYS),
      .SETS(SETS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tp_rp_rd_valid(rd_valid),
      .tp_rp_rd_set(rd_set),
      .tp_rp_t3_group_mask(group_mask),
      .tp_rp_t3_rsv(rsv),
      .tp_rp_t3_dirty(dirty),
      .rp_t3_victim_valid(victim_valid),
      .rp_t3_victim_way(victim_way),
      .rp_t3_victim_dirty(victim_dirty),
      .rp_t3_err(state_err),
      .tp_rp_upd_valid(upd_valid),
      .tp_rp_upd_promote(upd_promote),
      .tp_rp_upd_way(upd_way),
      .tp_rp_upd_alloc(upd_alloc),
      .rp_init_done(init_done)
  );

  // Check the positions of every group
  function groups_ok;
    input [POS_BITS-1:0] pos;
    integer g;
    integer i;
    reg [3:0] seen;
    begin
      groups_ok = 1'b1;
      for (g = 0; g < GROUPS; g = g + 1) begin
        seen = 4'b0000;
        for (i = 0; i < 4; i = i + 1) seen[pos[2*(4*g+i)+:2]] = 1'b1;
        if (seen != 4'b1111) groups_ok = 1'b0;
      end
    end
  endfunction

  function row_ok;
    input [STATE_W-1:0] row;
    begin
      row_ok = groups_ok(row[POS_BITS-1:0]) && !(^row);
    end
  endfunction

  // Hold lookups until the walk ends
  always @* if (rst_n) assume (!rd_valid || init_done);

  // Walked and updated rows stay valid
  integer r;

  always @* begin
    if (rst_n) begin
      for (r = 0; r < SETS; r = r + 1)
        if (init_done || r < dut.init_set_reg) assert (row_ok(dut.u_state_ram.mem[r]));
      if (dut.t1_valid_reg) assert (row_ok(dut.u_state_ram.g_model.array_out));
      if (dut.t2_valid_reg) assert (row_ok(dut.u_state_ram.rd_data));
      if (dut.ram_wr_en) assert (row_ok(dut.ram_wr_data));
      assert (!dut.init_busy_reg || !init_done);
      assert (dut.init_busy_reg || init_done);
    end
  end

  // Every pipeline copy of a row is a permutation
  always @* begin
    if (rst_n) begin
      assert (groups_ok(dut.t2_byp_state_reg[POS_BITS-1:0]));
      assert (groups_ok(dut.t3_state_reg[POS_BITS-1:0]));
      assert (groups_ok(dut.t4_state_reg[POS_BITS-1:0]));
      assert (groups_ok(dut.last_state_reg[POS_BITS-1:0]));
      assert (groups_ok(dut.upd_logic[POS_BITS-1:0]));
    end
  end

  // Rows written by the unit never raise an error
  always @* if (rst_n) assert (!state_err);

  // Rebuild the T3 view from the full update
  wire t3_t4_hit = dut.upd_commit && dut.t4_set_reg == dut.t3_set_reg;
  wire [LOGIC_W-1:0] view = t3_t4_hit ? dut.upd_logic : dut.t3_state_reg;
  wire [GROUP_W-1:0] view_cnt = view[POS_BITS+:GROUP_W];
  reg [GROUPS-1:0] open;
  reg [WAY_W-1:0] bottom[0:GROUPS-1];
  integer g;
  integer i;

  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      bottom[g] = {WAY_W{1'b0}};
      for (i = 0; i < 4; i = i + 1)
        if (view[2*(4*g+i)+:2] == 2'd0) bottom[g] = 4 * g + i;
      open[g] = group_mask[g] && !rsv[bottom[g]];
    end
  end

  // The victim is the bottom of the first open group from the counter
  wire [GROUP_W-1:0] victim_group = victim_way[WAY_W-1:2];
  reg passed;
  integer k;

  always @* begin
    if (rst_n) begin
      if (victim_valid) begin
        assert (dut.t3_valid_reg);
        assert (view[2*victim_way+:2] == 2'd0);
        assert (group_mask[victim_group]);
        assert (!rsv[victim_way]);
        passed = 1'b0;
        for (k = 0; k < GROUPS; k = k + 1) begin
          if (view_cnt + k[GROUP_W-1:0] == victim_group) passed = 1'b1;
          if (!passed) assert (!open[view_cnt+k[GROUP_W-1:0]]);
        end
      end
      if (dut.t3_valid_reg && !victim_valid) assert (open == {GROUPS{1'b0}});
    end
  end

endmodule
