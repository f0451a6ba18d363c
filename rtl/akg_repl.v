// Replacement state
`include "akg_defs.vh"

module akg_repl #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter SET_W  = $clog2(SETS),
    parameter WAY_W  = $clog2(WAYS),
    parameter GROUPS = WAYS / 4
) (
    input wire clk,
    input wire rst_n,
    input wire tp_rp_rd_valid,
    input wire [SET_W-1:0] tp_rp_rd_set,
    input wire [GROUPS-1:0] tp_rp_t3_group_mask,
    input wire [WAYS-1:0] tp_rp_t3_rsv,
    input wire [WAYS-1:0] tp_rp_t3_dirty,
    output wire rp_t3_victim_valid,
    output wire [WAY_W-1:0] rp_t3_victim_way,
    output wire rp_t3_victim_dirty,
    output wire rp_t3_err,
    input wire tp_rp_upd_valid,
    input wire tp_rp_upd_promote,
    input wire [WAY_W-1:0] tp_rp_upd_way,
    input wire tp_rp_upd_alloc,
    output wire rp_init_done
);

  // Lay out the state row
  // Way w keeps its position in bits [2w+1:2w], with the counter above and parity on top. The
  // grouped policy and its state size follow "Cache Replacement Policy for Improving Last-Level
  // Cache Performance in Processors", section 2 (Figure 1) and section 4.5.
  localparam POS_W = 2;
  localparam GROUP_SIZE = 4;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam POS_BITS = POS_W * WAYS;
  localparam CNT_LSB = POS_BITS;
  localparam LOGIC_W = POS_BITS + GROUP_W;
  localparam STATE_W = LOGIC_W + 1;
  localparam [POS_W-1:0] POS_TOP = 2'd3;

  // Place way 4g+i at position i
  function [STATE_W-1:0] way_order;
    input [STATE_W-1:0] base;
    integer w;
    begin
      way_order = base;
      for (w = 0; w < WAYS; w = w + 1) way_order[POS_W*w+:POS_W] = w[POS_W-1:0];
    end
  endfunction

  localparam [STATE_W-1:0] WAY_ORDER = way_order({STATE_W{1'b0}});
  localparam [SET_W-1:0] LAST_SET = SETS[SET_W-1:0] - 1'b1;
  localparam [WAYS-1:0] WAY_BOTTOM = {GROUPS{4'b0001}};
  localparam [WAYS-1:0] WAY_SECOND = {GROUPS{4'b0010}};

  // Check a group's permutation
  function perm_bad;
    input [POS_W*GROUP_SIZE-1:0] group_pos;
    integer i;
    integer j;
    begin
      perm_bad = 1'b0;
      for (i = 0; i < GROUP_SIZE; i = i + 1)
      for (j = i + 1; j < GROUP_SIZE; j = j + 1)
      if (group_pos[POS_W*i+:POS_W] == group_pos[POS_W*j+:POS_W]) perm_bad = 1'b1;
    end
  endfunction

  // Find the ways at a position
  function [GROUP_SIZE-1:0] ways_at;
    input [POS_W*GROUP_SIZE-1:0] group_pos;
    input [POS_W-1:0] pos;
    integer i;
    begin
      for (i = 0; i < GROUP_SIZE; i = i + 1) ways_at[i] = group_pos[POS_W*i+:POS_W] == pos;
    end
  endfunction

  // Encode a one-hot way
  function [1:0] encode4;
    input [GROUP_SIZE-1:0] onehot;
    integer i;
    begin
      encode4 = 2'd0;
      for (i = 0; i < GROUP_SIZE; i = i + 1) if (onehot[i]) encode4 = encode4 | i[1:0];
    end
  endfunction

  // Take one bit of a group
  function bit_at4;
    input [GROUP_SIZE-1:0] bits;
    input [1:0] index;
    begin
      bit_at4 = bits[index];
    end
  endfunction

  // Pipeline registers
  reg t1_valid_reg;
  reg [SET_W-1:0] t1_set_reg;
  reg t2_valid_reg;
  reg [SET_W-1:0] t2_set_reg;
  reg t2_byp_reg;
  reg [LOGIC_W-1:0] t2_byp_state_reg;
  reg t3_valid_reg;
  reg [SET_W-1:0] t3_set_reg;
  reg [LOGIC_W-1:0] t3_state_reg;
  reg t3_err_reg;
  reg t3_t4_same_reg;
  reg t4_valid_reg;
  reg [SET_W-1:0] t4_set_reg;
  reg [LOGIC_W-1:0] t4_state_reg;
  reg [WAYS-1:0] t4_bottom_reg;
  reg [WAYS-1:0] t4_second_reg;
  reg [GROUP_W-1:0] t4_group_reg;

  // Hold the last write. An op at T1 cannot read it from the RAM yet.
  reg last_valid_reg;
  reg [SET_W-1:0] last_set_reg;
  reg [LOGIC_W-1:0] last_state_reg;

  reg init_busy_reg;
  reg init_done_reg;
  reg [SET_W-1:0] init_set_reg;

  wire [STATE_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [SET_W-1:0] ram_wr_addr;
  wire [STATE_W-1:0] ram_wr_data;

  akg_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .clk(clk),
      .rd_en(tp_rp_rd_valid),
      .rd_addr(tp_rp_rd_set),
      .rd_data(ram_rd_data),
      .wr_en(ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Update the row at T4
  wire [POS_BITS-1:0] t4_pos = t4_state_reg[POS_BITS-1:0];
  wire [GROUP_W-1:0] t4_cnt = t4_state_reg[CNT_LSB+:GROUP_W];
  wire [GROUP_W-1:0] t4_cnt_next = t4_group_reg + 1'b1;
  wire upd_commit = tp_rp_upd_valid && t4_valid_reg;
  wire [GROUPS-1:0] upd_group_sel = {{(GROUPS - 1) {1'b0}}, 1'b1} << tp_rp_upd_way[WAY_W-1:2];
  reg [POS_BITS-1:0] promoted_pos;
  wire [POS_BITS-1:0] upd_pos = tp_rp_upd_promote ? promoted_pos : t4_pos;
  wire [GROUP_W-1:0] upd_cnt = tp_rp_upd_alloc ? t4_cnt_next : t4_cnt;
  wire [STATE_W-1:0] upd_state;
  integer u;

  // Swap a way with the one above
  function [POS_W*GROUP_SIZE-1:0] swap_up;
    input [POS_W*GROUP_SIZE-1:0] group_pos;
    input integer way;
    reg [POS_W-1:0] way_pos;
    reg [POS_W-1:0] next_pos;
    integer j;
    begin
      way_pos  = group_pos[POS_W*way+:POS_W];
      next_pos = way_pos + 1'b1;
      swap_up  = group_pos;
      if (way_pos != POS_TOP) begin
        for (j = 0; j < GROUP_SIZE; j = j + 1) begin
          if (j == way) swap_up[POS_W*j+:POS_W] = next_pos;
          else if (group_pos[POS_W*j+:POS_W] == next_pos) swap_up[POS_W*j+:POS_W] = way_pos;
        end
      end
    end
  endfunction

  reg [POS_W*GROUP_SIZE*GROUP_SIZE-1:0] swapped;
  integer h;

  always @* begin
    for (u = 0; u < GROUPS; u = u + 1) begin
      for (h = 0; h < GROUP_SIZE; h = h + 1)
      swapped[POS_W*GROUP_SIZE*h+:POS_W*GROUP_SIZE] =
          swap_up(t4_pos[POS_W*GROUP_SIZE*u+:POS_W*GROUP_SIZE], h);
      promoted_pos[POS_W*GROUP_SIZE*u+:POS_W*GROUP_SIZE] = upd_group_sel[u] ?
          swapped[POS_W*GROUP_SIZE*tp_rp_upd_way[1:0]+:POS_W*GROUP_SIZE] :
          t4_pos[POS_W*GROUP_SIZE*u+:POS_W*GROUP_SIZE];
    end
  end

  // Take parity from the counter
  // Each group holds positions 0 to 3 once, so its position bits XOR to zero. This keeps the
  // row-wide XOR tree out of the T4 path.
  wire [LOGIC_W-1:0] upd_logic = {upd_cnt, upd_pos};
  assign upd_state   = {^upd_cnt, upd_logic};

  // Drive the write port
  assign ram_wr_en   = init_busy_reg || upd_commit;
  assign ram_wr_addr = init_busy_reg ? init_set_reg : t4_set_reg;
  assign ram_wr_data = init_busy_reg ? WAY_ORDER : upd_state;

  // Forward writes to T1
  wire t1_last_hit = last_valid_reg && last_set_reg == t1_set_reg;
  wire t1_t4_hit = upd_commit && t4_set_reg == t1_set_reg;

  // Check the row read at T2
  wire t2_t4_hit = upd_commit && t4_set_reg == t2_set_reg;
  wire ram_parity_err = ^ram_rd_data;
  reg ram_perm_err;
  integer c;

  always @* begin
    ram_perm_err = 1'b0;
    for (c = 0; c < GROUPS; c = c + 1)
    if (perm_bad(ram_rd_data[POS_W*GROUP_SIZE*c+:POS_W*GROUP_SIZE])) ram_perm_err = 1'b1;
  end

  wire ram_err = ram_parity_err || ram_perm_err;
  wire [LOGIC_W-1:0] ram_state = ram_err ? WAY_ORDER[LOGIC_W-1:0] : ram_rd_data[LOGIC_W-1:0];
  wire [LOGIC_W-1:0] t2_state = t2_t4_hit ? upd_logic : (t2_byp_reg ? t2_byp_state_reg : ram_state);
  wire t2_err = t2_valid_reg && !t2_t4_hit && !t2_byp_reg && ram_err;

  // Pick the victim for one view
  // The result is {dirty, found, group, way}. With no permitted group left, the counter's group
  // is returned. Every start group is searched and the counter selects one, so the late masks
  // pass through a few balanced AND-OR levels only. The dirty flag of each group's bottom way
  // travels with its way number, so the victim's flag needs no select by the late victim way.
  function [GROUP_W+3:0] pick_victim;
    input [WAYS-1:0] bottom;
    input [GROUP_W-1:0] count;
    input [GROUPS-1:0] group_mask;
    input [WAYS-1:0] rsv;
    input [WAYS-1:0] dirty;
    reg [GROUPS-1:0] avail;
    reg [2*GROUPS-1:0] group_way;
    reg [GROUPS-1:0] group_dirty;
    reg start_dirty;
    reg [GROUPS-1:0] first;
    reg seen;
    reg [GROUP_W-1:0] probe;
    reg [GROUP_W-1:0] start_group;
    reg [1:0] start_way;
    integer a;
    integer b;
    integer i;
    begin
      for (a = 0; a < GROUPS; a = a + 1) begin
        avail[a] = group_mask[a] &&
            !(|(rsv[GROUP_SIZE*a+:GROUP_SIZE] & bottom[GROUP_SIZE*a+:GROUP_SIZE]));
        group_way[2*a+:2] = encode4(bottom[GROUP_SIZE*a+:GROUP_SIZE]);
        group_dirty[a] = bit_at4(dirty[GROUP_SIZE*a+:GROUP_SIZE], group_way[2*a+:2]);
      end
      pick_victim = {(GROUP_W + 4) {1'b0}};
      for (b = 0; b < GROUPS; b = b + 1) begin
        seen = 1'b0;
        for (i = 0; i < GROUPS; i = i + 1) begin
          probe = b[GROUP_W-1:0] + i[GROUP_W-1:0];
          first[i] = avail[probe] && !seen;
          seen = seen || avail[probe];
        end
        start_group = seen ? {GROUP_W{1'b0}} : b[GROUP_W-1:0];
        start_way   = seen ? 2'd0 : group_way[2*b+:2];
        start_dirty = seen ? 1'b0 : group_dirty[b];
        for (i = 0; i < GROUPS; i = i + 1) begin
          probe = b[GROUP_W-1:0] + i[GROUP_W-1:0];
          start_group = start_group | ({GROUP_W{first[i]}} & probe);
          start_way = start_way | ({2{first[i]}} & group_way[2*probe+:2]);
          start_dirty = start_dirty | (first[i] & group_dirty[probe]);
        end
        pick_victim = pick_victim | ({(GROUP_W + 4) {count == b[GROUP_W-1:0]}} &
            {start_dirty, seen, start_group, start_way});
      end
    end
  endfunction

  // Forward the T4 update to T3
  // A promotion changes a group's bottom only when it moves the bottom way, and the way at
  // position 1 then takes its place. The T4 bottom and second ways are registered beside the
  // row, so the victim search starts from flops rather than from the wide position decode.
  wire t3_t4_hit = upd_commit && t3_t4_same_reg;
  wire [WAYS-1:0] t4_bottom = t4_bottom_reg;
  wire [WAYS-1:0] t4_second = t4_second_reg;
  reg [WAYS-1:0] t3_bottom;
  reg [WAYS-1:0] t3_second;
  reg [WAYS-1:0] upd_bottom;
  reg [WAYS-1:0] upd_second;
  reg [WAYS-1:0] fwd_bottom;
  reg [2*GROUPS-1:0] t4_bottom_way;
  reg [GROUPS-1:0] moved_group;
  integer g;

  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      t3_bottom[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(t3_state_reg[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd0);
      t3_second[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(t3_state_reg[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd1);
      upd_bottom[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(upd_pos[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd0);
      upd_second[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(upd_pos[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd1);
      t4_bottom_way[2*g+1] = t4_bottom[GROUP_SIZE*g+3] || t4_bottom[GROUP_SIZE*g+2];
      t4_bottom_way[2*g] = t4_bottom[GROUP_SIZE*g+3] || t4_bottom[GROUP_SIZE*g+1];
      moved_group[g] = tp_rp_upd_way == {g[GROUP_W-1:0], t4_bottom_way[2*g+:2]};
      if (moved_group[g]) fwd_bottom[GROUP_SIZE*g+:GROUP_SIZE] = t4_second[GROUP_SIZE*g+:GROUP_SIZE];
      else fwd_bottom[GROUP_SIZE*g+:GROUP_SIZE] = t4_bottom[GROUP_SIZE*g+:GROUP_SIZE];
    end
  end

  // Only the bound checker reads these bottom ways.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS-1:0] eff_bottom = !t3_t4_hit ? t3_bottom :
      (tp_rp_upd_promote ? fwd_bottom : t4_bottom);
  /* verilator lint_on UNUSEDSIGNAL */

  // Search every outcome
  // Every outcome of the T4 update is searched ahead and the update flags select one at the end,
  // so the victim does not wait for the commit decision.
  localparam PICK_W = GROUP_W + 4;
  reg [WAYS-1:0] moved_bottom;
  reg [GROUPS*PICK_W-1:0] pick_moved;
  reg [GROUPS*PICK_W-1:0] pick_moved_alloc;
  integer m;

  always @* begin
    for (m = 0; m < GROUPS; m = m + 1) begin
      moved_bottom = t4_bottom;
      moved_bottom[GROUP_SIZE*m+:GROUP_SIZE] = t4_second[GROUP_SIZE*m+:GROUP_SIZE];
      pick_moved[PICK_W*m+:PICK_W] =
          pick_victim(moved_bottom, t4_cnt, tp_rp_t3_group_mask, tp_rp_t3_rsv, tp_rp_t3_dirty);
      pick_moved_alloc[PICK_W*m+:PICK_W] =
          pick_victim(moved_bottom, t4_cnt_next, tp_rp_t3_group_mask, tp_rp_t3_rsv, tp_rp_t3_dirty);
    end
  end

  wire [PICK_W-1:0] pick_t3 = pick_victim(
      t3_bottom, t3_state_reg[CNT_LSB+:GROUP_W], tp_rp_t3_group_mask, tp_rp_t3_rsv, tp_rp_t3_dirty
  );
  wire [PICK_W-1:0] pick_hold = pick_victim(
      t4_bottom, t4_cnt, tp_rp_t3_group_mask, tp_rp_t3_rsv, tp_rp_t3_dirty
  );
  wire [PICK_W-1:0] pick_alloc = pick_victim(
      t4_bottom, t4_cnt_next, tp_rp_t3_group_mask, tp_rp_t3_rsv, tp_rp_t3_dirty
  );

  // Select this cycle's outcome
  // The moved group is known early from registers, so its searches are picked first. The commit
  // and promote flags arrive last and only pass the final muxes.
  reg [PICK_W-1:0] pick_promote;
  reg [PICK_W-1:0] pick_both;
  integer s;

  always @* begin
    pick_promote = (|moved_group) ? {PICK_W{1'b0}} : pick_hold;
    pick_both = (|moved_group) ? {PICK_W{1'b0}} : pick_alloc;
    for (s = 0; s < GROUPS; s = s + 1) begin
      pick_promote = pick_promote | ({PICK_W{moved_group[s]}} & pick_moved[PICK_W*s+:PICK_W]);
      pick_both = pick_both | ({PICK_W{moved_group[s]}} & pick_moved_alloc[PICK_W*s+:PICK_W]);
    end
  end

  wire [PICK_W-1:0] pick_fwd = tp_rp_upd_promote ?
      (tp_rp_upd_alloc ? pick_both : pick_promote) : (tp_rp_upd_alloc ? pick_alloc : pick_hold);
  wire [PICK_W-1:0] pick = t3_t4_hit ? pick_fwd : pick_t3;

  wire victim_found = pick[GROUP_W+2];
  wire [GROUP_W-1:0] victim_group = pick[2+:GROUP_W];

  assign rp_t3_victim_valid = t3_valid_reg && victim_found;
  assign rp_t3_victim_way = {victim_group, pick[1:0]};
  assign rp_t3_victim_dirty = pick[GROUP_W+3];
  assign rp_t3_err = t3_valid_reg && t3_err_reg && !t3_t4_hit;

  // Advance the pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
      t1_set_reg <= {SET_W{1'b0}};
      t2_valid_reg <= 1'b0;
      t2_set_reg <= {SET_W{1'b0}};
      t2_byp_reg <= 1'b0;
      t2_byp_state_reg <= WAY_ORDER[LOGIC_W-1:0];
      t3_valid_reg <= 1'b0;
      t3_set_reg <= {SET_W{1'b0}};
      t3_state_reg <= WAY_ORDER[LOGIC_W-1:0];
      t3_err_reg <= 1'b0;
      t3_t4_same_reg <= 1'b1;
      t4_valid_reg <= 1'b0;
      t4_set_reg <= {SET_W{1'b0}};
      t4_state_reg <= WAY_ORDER[LOGIC_W-1:0];
      t4_bottom_reg <= WAY_BOTTOM;
      t4_second_reg <= WAY_SECOND;
      t4_group_reg <= {GROUP_W{1'b0}};
      last_valid_reg <= 1'b0;
      last_set_reg <= {SET_W{1'b0}};
      last_state_reg <= WAY_ORDER[LOGIC_W-1:0];
    end else begin
      t1_valid_reg <= tp_rp_rd_valid;
      t1_set_reg <= tp_rp_rd_set;
      t2_valid_reg <= t1_valid_reg;
      t2_set_reg <= t1_set_reg;
      t2_byp_reg <= t1_t4_hit || t1_last_hit;
      t2_byp_state_reg <= t1_t4_hit ? upd_logic : last_state_reg;
      t3_valid_reg <= t2_valid_reg;
      t3_set_reg <= t2_set_reg;
      t3_state_reg <= t2_state;
      t3_err_reg <= t2_err;
      t3_t4_same_reg <= t2_set_reg == t3_set_reg;
      t4_valid_reg <= t3_valid_reg;
      t4_set_reg <= t3_set_reg;
      t4_state_reg <= t3_t4_hit ? upd_logic : t3_state_reg;
      t4_bottom_reg <= t3_t4_hit ? upd_bottom : t3_bottom;
      t4_second_reg <= t3_t4_hit ? upd_second : t3_second;
      t4_group_reg <= victim_group;
      last_valid_reg <= upd_commit;
      last_set_reg <= t4_set_reg;
      last_state_reg <= upd_logic;
    end
  end

  // Walk every set after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      init_busy_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_set_reg  <= {SET_W{1'b0}};
    end else if (init_busy_reg) begin
      init_set_reg <= init_set_reg + 1'b1;
      if (init_set_reg == LAST_SET) begin
        init_busy_reg <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  assign rp_init_done = init_done_reg;

endmodule
