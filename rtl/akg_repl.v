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
    output wire rp_t3_victim_valid,
    output wire [WAY_W-1:0] rp_t3_victim_way,
    output wire rp_t3_err,
    input wire tp_rp_upd_valid,
    input wire tp_rp_upd_promote,
    input wire [WAY_W-1:0] tp_rp_upd_way,
    input wire tp_rp_upd_alloc,
    output wire rp_init_done
);

  // State row layout
  // Way w keeps its position in bits [2w+1:2w], the counter sits above the
  // positions and the parity bit is the top bit. The grouped policy and its
  // state size follow "Cache Replacement Policy for Improving Last-Level Cache
  // Performance in Processors", section 2 (Figure 1) and section 4.5.
  localparam POS_W = 2;
  localparam GROUP_SIZE = 4;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam POS_BITS = POS_W * WAYS;
  localparam CNT_LSB = POS_BITS;
  localparam LOGIC_W = POS_BITS + GROUP_W;
  localparam STATE_W = LOGIC_W + 1;
  localparam [POS_W-1:0] POS_TOP = 2'd3;

  // Way order: way 4g+i at position i, counter 0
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

  // Flag a group whose positions are not a permutation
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

  // Select ways of one group at a given position, one-hot
  function [GROUP_SIZE-1:0] ways_at;
    input [POS_W*GROUP_SIZE-1:0] group_pos;
    input [POS_W-1:0] pos;
    integer i;
    begin
      for (i = 0; i < GROUP_SIZE; i = i + 1) ways_at[i] = group_pos[POS_W*i+:POS_W] == pos;
    end
  endfunction

  // Encode a one-hot way within a group
  function [1:0] encode4;
    input [GROUP_SIZE-1:0] onehot;
    integer i;
    begin
      encode4 = 2'd0;
      for (i = 0; i < GROUP_SIZE; i = i + 1) if (onehot[i]) encode4 = encode4 | i[1:0];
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
  reg t4_valid_reg;
  reg [SET_W-1:0] t4_set_reg;
  reg [LOGIC_W-1:0] t4_state_reg;
  reg [GROUP_W-1:0] t4_group_reg;

  // Last state written, not yet readable by an op at T1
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

  // T4 update
  wire [POS_BITS-1:0] t4_pos = t4_state_reg[POS_BITS-1:0];
  wire [GROUP_W-1:0] t4_cnt = t4_state_reg[CNT_LSB+:GROUP_W];
  wire upd_commit = tp_rp_upd_valid && t4_valid_reg;
  wire [WAYS-1:0] upd_way_sel = {{(WAYS - 1) {1'b0}}, 1'b1} << tp_rp_upd_way;
  wire [GROUPS-1:0] upd_group_sel = {{(GROUPS - 1) {1'b0}}, 1'b1} << tp_rp_upd_way[WAY_W-1:2];
  wire [POS_W-1:0] upd_way_pos = t4_pos[POS_W*tp_rp_upd_way+:POS_W];
  wire [POS_W-1:0] upd_next_pos = upd_way_pos + 1'b1;
  reg [POS_BITS-1:0] upd_pos;
  wire [GROUP_W-1:0] upd_cnt = tp_rp_upd_alloc ? t4_group_reg + 1'b1 : t4_cnt;
  wire [STATE_W-1:0] upd_state;
  integer w;

  // Swap the promoted way with the one just above it
  always @* begin
    upd_pos = t4_pos;
    if (tp_rp_upd_promote && upd_way_pos != POS_TOP) begin
      for (w = 0; w < WAYS; w = w + 1) begin
        if (upd_way_sel[w]) upd_pos[POS_W*w+:POS_W] = upd_next_pos;
        else if (upd_group_sel[w/GROUP_SIZE] && t4_pos[POS_W*w+:POS_W] == upd_next_pos)
          upd_pos[POS_W*w+:POS_W] = upd_way_pos;
      end
    end
  end

  // Every group holds the positions 0 to 3 once, so its position bits XOR to
  // zero and the parity of the row reduces to the counter bits. This keeps the
  // 35-bit XOR tree out of the T4 path.
  wire [LOGIC_W-1:0] upd_logic = {upd_cnt, upd_pos};
  assign upd_state   = {^upd_cnt, upd_logic};

  // Write port
  assign ram_wr_en   = init_busy_reg || upd_commit;
  assign ram_wr_addr = init_busy_reg ? init_set_reg : t4_set_reg;
  assign ram_wr_data = init_busy_reg ? WAY_ORDER : upd_state;

  // T1 bypass from the last write and from T4
  wire t1_last_hit = last_valid_reg && last_set_reg == t1_set_reg;
  wire t1_t4_hit = upd_commit && t4_set_reg == t1_set_reg;

  // T2 check of the row read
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

  // T3 view of the set, with the commit at T4 forwarded
  // The bottom ways after a T4 promotion are picked from the T4 row's own
  // bottom and position-1 ways, so the victim choice does not wait for the
  // full update.
  wire t3_t4_hit = upd_commit && t4_set_reg == t3_set_reg;
  wire [WAYS-1:0] upd_way_onehot = {{(WAYS - 1) {1'b0}}, tp_rp_upd_promote} << tp_rp_upd_way;
  reg [WAYS-1:0] t3_bottom;
  reg [WAYS-1:0] t4_bottom;
  reg [WAYS-1:0] t4_second;
  reg [WAYS-1:0] fwd_bottom;
  reg [WAYS-1:0] eff_bottom;
  integer g;

  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      t3_bottom[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(t3_state_reg[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd0);
      t4_bottom[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(t4_pos[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd0);
      t4_second[GROUP_SIZE*g+:GROUP_SIZE] =
          ways_at(t4_pos[POS_W*GROUP_SIZE*g+:POS_W*GROUP_SIZE], 2'd1);
      if (|(upd_way_onehot[GROUP_SIZE*g+:GROUP_SIZE] & t4_bottom[GROUP_SIZE*g+:GROUP_SIZE]))
        fwd_bottom[GROUP_SIZE*g+:GROUP_SIZE] = t4_second[GROUP_SIZE*g+:GROUP_SIZE];
      else fwd_bottom[GROUP_SIZE*g+:GROUP_SIZE] = t4_bottom[GROUP_SIZE*g+:GROUP_SIZE];
    end
    eff_bottom = t3_t4_hit ? fwd_bottom : t3_bottom;
  end

  wire [GROUP_W-1:0] eff_cnt = t3_t4_hit ? upd_cnt : t3_state_reg[CNT_LSB+:GROUP_W];

  // Choose the victim group
  reg [GROUPS-1:0] group_avail;
  reg victim_found;
  reg [GROUP_W-1:0] victim_group;
  reg [GROUP_W-1:0] probe_group;
  reg [GROUP_SIZE-1:0] victim_onehot;
  integer a;
  integer k;

  always @* begin
    for (a = 0; a < GROUPS; a = a + 1)
    group_avail[a] = tp_rp_t3_group_mask[a] &&
        !(|(tp_rp_t3_rsv[GROUP_SIZE*a+:GROUP_SIZE] & eff_bottom[GROUP_SIZE*a+:GROUP_SIZE]));
    victim_found = 1'b0;
    victim_group = eff_cnt;
    for (k = GROUPS - 1; k >= 0; k = k - 1) begin
      probe_group = eff_cnt + k[GROUP_W-1:0];
      if (group_avail[probe_group]) begin
        victim_found = 1'b1;
        victim_group = probe_group;
      end
    end
    victim_onehot = eff_bottom[GROUP_SIZE*victim_group+:GROUP_SIZE];
  end

  assign rp_t3_victim_valid = t3_valid_reg && victim_found;
  assign rp_t3_victim_way = {victim_group, encode4(victim_onehot)};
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
      t4_valid_reg <= 1'b0;
      t4_set_reg <= {SET_W{1'b0}};
      t4_state_reg <= WAY_ORDER[LOGIC_W-1:0];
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
      t4_valid_reg <= t3_valid_reg;
      t4_set_reg <= t3_set_reg;
      t4_state_reg <= t3_t4_hit ? upd_logic : t3_state_reg;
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
