// Slice invariant checker
`include "akg_defs.vh"

module akg_inv_chk #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter MSHR_W = $clog2(MSHRS),
    parameter WBUF_W = $clog2(WBUFS),
    parameter GROUPS = WAYS / 4,
    parameter GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    parameter LOGIC_W = 2 * WAYS + GROUP_W
) (
    input wire clk,
    input wire rst_n,
    input wire ms_rst_n,

    input wire rp_t3_valid,
    input wire [SET_W-1:0] rp_t3_set,
    input wire [LOGIC_W-1:0] rp_t3_state,
    input wire [LOGIC_W-1:0] rp_t4_state,
    input wire [SET_W-1:0] rp_t4_set,
    input wire rp_upd_commit,
    input wire [LOGIC_W-1:0] rp_upd_logic,
    input wire [GROUPS-1:0] tp_rp_t3_group_mask,
    input wire [WAYS-1:0] tp_rp_t3_rsv,
    input wire rp_t3_victim_valid,
    input wire [WAY_W-1:0] rp_t3_victim_way,

    input wire [MSHRS-1:0] ms_valid,
    input wire [MSHRS-1:0] ms_noalloc,
    input wire [MSHRS-1:0] ms_fetch,
    input wire [`AKG_LINE_W-1:0] ms_line[0:MSHRS-1],
    input wire [WAY_W-1:0] ms_way[0:MSHRS-1],
    input wire [WBUFS-1:0] wb_valid,
    input wire [`AKG_LINE_W-1:0] wb_line[0:WBUFS-1],
    input wire [WBUFS-1:0] wb_send,
    input wire [WBUFS-1:0] wb_refused,

    input wire tp_t1_valid,
    input wire [`AKG_LINE_W-1:0] tp_t1_line,
    input wire ms_t2_hit,
    input wire [MSHR_W-1:0] ms_t2_idx,
    input wire ms_t2_closed,
    input wire ms_t2_full,
    input wire ms_t2_has_read,
    input wire ms_t2_noalloc,
    input wire [WAYS-1:0] ms_t2_rsv,
    input wire wb_t2_hit,
    input wire tp_ms_alloc_valid,
    input wire [MSHR_W-1:0] tp_ms_alloc_idx,
    input wire [`AKG_LINE_W-1:0] tp_ms_alloc_line,
    input wire [WAY_W-1:0] tp_ms_alloc_way,
    input wire tp_ms_alloc_noalloc,
    input wire tp_ms_alloc_fetch,
    input wire tp_ms_merge_valid,
    input wire [MSHR_W-1:0] tp_ms_merge_idx,
    input wire tp_ms_merge_write,
    input wire tp_wb_alloc_valid,
    input wire [`AKG_LINE_W-1:0] tp_wb_alloc_line,
    input wire tp_wb_alloc_wthru,
    input wire tp_dop_valid,
    input wire [`AKG_DOP_W-1:0] tp_dop_kind,
    input wire [SET_W-1:0] tp_dop_set,
    input wire [`AKG_LINE_W-SET_W-1:0] tp_dop_tag,
    input wire tp_fill_grant,
    input wire ms_fill_valid,
    input wire [MSHR_W-1:0] ms_fill_idx,
    input wire [`AKG_LINE_W-1:0] ms_fill_line,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire wb_ms_r_valid,
    input wire [MSHR_W-1:0] wb_ms_r_idx,
    input wire wb_ms_r_last,
    input wire dt_wb_valid,
    input wire [WBUF_W-1:0] dt_wb_idx,
    input wire dt_wb_drop,
    input wire wb_row_read,
    input wire m_axi_awvalid,
    input wire m_axi_awready,
    input wire [`AKG_MID_W-1:0] m_axi_awid
);

  localparam LINE_W = `AKG_LINE_W;
  localparam RECS = 3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Permutation check of every group
  function automatic groups_ok(input [2*WAYS-1:0] pos);
    reg [3:0] seen;
    begin
      groups_ok = 1'b1;
      for (int g = 0; g < GROUPS; g++) begin
        seen = 4'b0000;
        for (int i = 0; i < 4; i++) seen[pos[2*(4*g+i)+:2]] = 1'b1;
        if (seen != 4'b1111) groups_ok = 1'b0;
      end
    end
  endfunction

  // Rebuild the T3 view from the full T4 update
  wire [LOGIC_W-1:0] view = (rp_upd_commit && rp_t4_set == rp_t3_set) ? rp_upd_logic : rp_t3_state;
  wire [GROUP_W-1:0] victim_group = rp_t3_victim_way[WAY_W-1:2];
  reg [GROUPS-1:0] group_open;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_open[g] = 1'b0;
      for (int i = 0; i < 4; i++)
        if (view[2*(4*g+i)+:2] == 2'd0)
          group_open[g] = tp_rp_t3_group_mask[g] && !tp_rp_t3_rsv[4*g+i];
    end
  end

  // Check the positions and the victim
  a_t3_perm :
  assert property (rp_t3_valid |-> groups_ok(rp_t3_state[2*WAYS-1:0]));
  a_t4_perm :
  assert property ($past(rp_t3_valid) |-> groups_ok(rp_t4_state[2*WAYS-1:0]));
  a_update_perm :
  assert property (rp_upd_commit |-> groups_ok(rp_upd_logic[2*WAYS-1:0]));
  a_victim_bottom :
  assert property (rp_t3_victim_valid |-> rp_t3_valid && view[2*rp_t3_victim_way+:2] == 2'd0 &&
      tp_rp_t3_group_mask[victim_group] && !tp_rp_t3_rsv[rp_t3_victim_way]);
  a_victim_none :
  assert property (rp_t3_valid && !rp_t3_victim_valid |-> group_open == '0);

  // Find lines held twice
  reg ms_line_twice;
  reg ms_way_twice;
  reg wb_line_twice;
  reg both_held;
  reg evict_held;

  always_comb begin
    ms_line_twice = 1'b0;
    ms_way_twice = 1'b0;
    wb_line_twice = 1'b0;
    both_held = 1'b0;
    evict_held = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (ms_valid[a] && ms_valid[b] && ms_line[a] == ms_line[b]) ms_line_twice = 1'b1;
        if (ms_valid[a] && ms_valid[b] && !ms_noalloc[a] && !ms_noalloc[b] &&
            ms_line[a][SET_W-1:0] == ms_line[b][SET_W-1:0] && ms_way[a] == ms_way[b])
          ms_way_twice = 1'b1;
      end
      for (int b = 0; b < WBUFS; b++)
        if (ms_valid[a] && wb_valid[b] && ms_line[a] == wb_line[b]) both_held = 1'b1;
      if (ms_valid[a] && ms_line[a] == tp_wb_alloc_line) evict_held = 1'b1;
    end
    for (int a = 0; a < WBUFS; a++) begin
      for (int b = a + 1; b < WBUFS; b++)
        if (wb_valid[a] && wb_valid[b] && wb_line[a] == wb_line[b]) wb_line_twice = 1'b1;
      if (wb_valid[a] && wb_line[a] == tp_wb_alloc_line) evict_held = 1'b1;
    end
  end

  // Check that lines and reserved ways have one holder
  a_mshr_line_once :
  assert property (disable iff (!ms_rst_n) !ms_line_twice);
  a_mshr_way_once :
  assert property (disable iff (!ms_rst_n) !ms_way_twice);
  a_wbuf_line_once :
  assert property (!wb_line_twice);
  a_line_one_unit :
  assert property (disable iff (!ms_rst_n) !both_held);

  // Keep the last three commits
  wire t4_line_cmt = (tp_ms_alloc_valid || tp_ms_merge_valid || (tp_wb_alloc_valid && tp_wb_alloc_wthru));
  wire [LINE_W-1:0] t4_line = tp_ms_alloc_valid ? tp_ms_alloc_line :
      (tp_ms_merge_valid ? ms_line[tp_ms_merge_idx] : tp_wb_alloc_line);
  wire t4_evict = tp_wb_alloc_valid && !tp_wb_alloc_wthru;
  wire t4_rsv = tp_ms_alloc_valid && !tp_ms_alloc_noalloc;
  reg [RECS-1:0] rec_line_valid;
  reg [LINE_W-1:0] rec_line[0:RECS-1];
  reg [RECS-1:0] rec_evict_valid;
  reg [LINE_W-1:0] rec_evict_line[0:RECS-1];
  reg [RECS-1:0] rec_rsv_valid;
  reg [SET_W-1:0] rec_rsv_set[0:RECS-1];
  reg [WAY_W-1:0] rec_rsv_way[0:RECS-1];
  reg [RECS-1:0] rec_grant;
  reg [LINE_W-1:0] rec_grant_line[0:RECS-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_line_valid <= '0;
      rec_evict_valid <= '0;
      rec_rsv_valid <= '0;
      rec_grant <= '0;
    end else begin
      rec_line_valid <= {rec_line_valid[RECS-2:0], t4_line_cmt};
      rec_evict_valid <= {rec_evict_valid[RECS-2:0], t4_evict};
      rec_rsv_valid <= {rec_rsv_valid[RECS-2:0], t4_rsv};
      rec_grant <= {rec_grant[RECS-2:0], tp_fill_grant};
    end
    for (int k = RECS - 1; k > 0; k--) begin
      rec_line[k] <= rec_line[k-1];
      rec_evict_line[k] <= rec_evict_line[k-1];
      rec_rsv_set[k] <= rec_rsv_set[k-1];
      rec_rsv_way[k] <= rec_rsv_way[k-1];
      rec_grant_line[k] <= rec_grant_line[k-1];
    end
    rec_line[0] <= t4_line;
    rec_evict_line[0] <= tp_wb_alloc_line;
    rec_rsv_set[0] <= tp_ms_alloc_line[SET_W-1:0];
    rec_rsv_way[0] <= tp_ms_alloc_way;
    rec_grant_line[0] <= ms_fill_line;
  end

  reg line_hazard;
  reg victim_hazard;
  reg way_taken;
  reg fill_hazard;

  always_comb begin
    line_hazard = 1'b0;
    victim_hazard = 1'b0;
    way_taken = 1'b0;
    fill_hazard = 1'b0;
    for (int k = 0; k < RECS; k++) begin
      if (rec_line_valid[k] && rec_line[k] == t4_line) line_hazard = 1'b1;
      if (rec_evict_valid[k] && rec_evict_line[k] == t4_line) victim_hazard = 1'b1;
      if (rec_rsv_valid[k] && rec_rsv_set[k] == tp_ms_alloc_line[SET_W-1:0] &&
          rec_rsv_way[k] == tp_ms_alloc_way)
        way_taken = 1'b1;
      if (rec_grant[k] && rec_grant_line[k] == t4_line) fill_hazard = 1'b1;
    end
  end

  // Find an allocation onto a way still reserved, and a write to a line in a write-back entry
  reg way_held;
  reg write_held;

  always_comb begin
    way_held = 1'b0;
    write_held = 1'b0;
    for (int a = 0; a < MSHRS; a++)
      if (ms_valid[a] && !ms_noalloc[a] && ms_line[a][SET_W-1:0] == tp_ms_alloc_line[SET_W-1:0] &&
          ms_way[a] == tp_ms_alloc_way)
        way_held = 1'b1;
    for (int a = 0; a < WBUFS; a++)
      if (wb_valid[a] && wb_line[a] == {tp_dop_tag, tp_dop_set}) write_held = 1'b1;
  end

  // Tag pipe rules that the unit proofs assume
  wire t4_new = tp_ms_alloc_valid || (tp_wb_alloc_valid && tp_wb_alloc_wthru);

  a_tp_lookup :
  assert property (t4_line_cmt |-> $past(tp_t1_valid, 3) && $past(tp_t1_line, 3) == t4_line);
  a_tp_miss :
  assert property (t4_new |-> !$past(ms_t2_hit, 2) && !$past(wb_t2_hit, 2));
  a_tp_merge :
  assert property (tp_ms_merge_valid |-> $past(ms_t2_hit, 2) && $past(ms_t2_idx, 2) == tp_ms_merge_idx &&
      !$past(wb_t2_hit, 2) && !$past(ms_t2_closed, 2) && !$past(ms_t2_full, 2) &&
      !(tp_ms_merge_write && $past(ms_t2_has_read || ms_t2_noalloc, 2)));
  a_tp_line_hazard :
  assert property (t4_line_cmt |-> !line_hazard && !fill_hazard);
  a_tp_victim_hazard :
  assert property (t4_new |-> !victim_hazard);
  a_tp_way_free :
  assert property (disable iff (!ms_rst_n) t4_rsv |-> !way_held && !way_taken);
  a_tp_evict_free :
  assert property (disable iff (!ms_rst_n) t4_evict |-> !evict_held && (!tp_ms_alloc_valid ||
      (tp_wb_alloc_line != tp_ms_alloc_line &&
       tp_wb_alloc_line[SET_W-1:0] == tp_ms_alloc_line[SET_W-1:0])));
  a_write_not_held :
  assert property (tp_dop_valid && tp_dop_kind == `AKG_DOP_WRITE |-> !write_held);

  // Count the rows read for the W channel whose address has not gone out
  wire aw_take = m_axi_awvalid && m_axi_awready;
  reg [WBUF_W+3:0] rows_unsent;
  wire [WBUF_W+3:0] rows_unsent_now = rows_unsent + wb_row_read - aw_take;

  always_ff @(posedge clk) begin
    if (!rst_n) rows_unsent <= '0;
    else rows_unsent <= rows_unsent_now;
  end

  // An address goes out only for a row read in an earlier cycle, so the count never wraps
  a_aw_after_read :
  assert property (aw_take |-> rows_unsent != '0);

  // Bound the wait of answered MSHRs and of written-back entries
  genvar e;

  generate
    for (e = 0; e < MSHRS; e = e + 1) begin : g_mshr
      reg waiting;
      reg waited;
      reg [MSHR_W:0] grants;
      wire answered = (wb_ms_r_valid && wb_ms_r_last && wb_ms_r_idx == e && ms_fetch[e]) ||
          (tp_ms_alloc_valid && tp_ms_alloc_idx == e && !tp_ms_alloc_fetch);

      always_ff @(posedge clk) begin
        if (!ms_rst_n) begin
          waiting <= 1'b0;
          grants  <= '0;
        end else if (answered) begin
          waiting <= 1'b1;
          grants  <= '0;
        end else if (waiting) begin
          if (ms_fill_valid && ms_fill_idx == e) waiting <= 1'b0;
          else if (tp_fill_grant) grants <= grants + 1'b1;
        end
      end

      a_fill_order :
      assert property (disable iff (!ms_rst_n) waiting |-> grants < MSHRS);
      a_fill_busy :
      assert property (disable iff (!ms_rst_n) waiting && waited |-> ms_fill_valid);
      a_free_at_commit :
      assert property (disable iff (!ms_rst_n) $past(ms_rst_n) && $fell(ms_valid[e]) |->
          $past(tp_fill_cmt_valid && tp_fill_cmt_idx == e));
    end

    for (e = 0; e < WBUFS; e = e + 1) begin : g_wbuf
      reg waiting;
      reg [WBUF_W+3:0] others;
      reg [WBUF_W+3:0] ahead;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          waiting <= 1'b0;
          others  <= '0;
          ahead   <= '0;
        end else if (dt_wb_valid && dt_wb_idx == e && !dt_wb_drop) begin
          waiting <= 1'b1;
          others  <= '0;
          ahead   <= rows_unsent_now;
        end else if (wb_refused[e]) begin
          waiting <= 1'b0;
        end else if (waiting && aw_take) begin
          if (m_axi_awid[WBUF_W-1:0] == e) waiting <= 1'b0;
          else others <= others + 1'b1;
        end
      end

      // Rows read before the data arrived leave first, in hold order, and round robin then
      // reads each other waiting entry at most once before this one
      a_aw_order :
      assert property (waiting |-> others < ahead + WBUFS);
    end
  endgenerate

endmodule
