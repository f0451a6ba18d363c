// Tag pipe and miss path checker
`include "akg_defs.vh"

module akg_pipe_chk #(
    parameter WAYS = 16,
    parameter MSHRS = 32,
    parameter MSHR_W = $clog2(MSHRS),
    parameter DT_HOLD_W = 3,
    parameter FREE_BOUND = 4 * MSHRS + 8
) (
    input wire clk,
    input wire rst_n,
    input wire ms_rst_n,
    input wire tp_op_ready,
    input wire [`AKG_QID_W-1:0] fe_op_qid,
    input wire tp_cmt_valid,
    input wire [`AKG_QID_W-1:0] tp_cmt_qid,
    input wire tp_cmt_replay,
    input wire t4_commit,
    input wire t4_replay_any,
    input wire t4_kill,
    input wire t3_front,
    input wire [WAYS-1:0] t3_match,
    input wire [WAYS-1:0] t3_way_dirty,
    input wire t3_wb_hit,
    input wire tp_ms_alloc_valid,
    input wire [MSHR_W-1:0] tp_ms_alloc_idx,
    input wire tp_ms_alloc_fetch,
    input wire tp_ms_merge_valid,
    input wire [MSHR_W-1:0] tp_ms_merge_idx,
    input wire tp_ms_merge_write,
    input wire tp_wb_alloc_valid,
    input wire tp_wb_alloc_wthru,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire [MSHRS-1:0] ms_valid,
    input wire [MSHRS-1:0] ms_fetch,
    input wire [MSHRS-1:0] ms_dirty,
    input wire [2:0] ms_ntgt[0:MSHRS-1],
    input wire wb_ms_r_valid,
    input wire [MSHR_W-1:0] wb_ms_r_idx,
    input wire wb_ms_r_last,
    input wire [DT_HOLD_W-1:0] dt_hold_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A dirty line in a way has no older copy waiting in a write-back entry
  a_dirty_way_unheld :
  assert property (t3_front && |(t3_match & t3_way_dirty) |-> !t3_wb_hit);

  // Follow every front op from its grant to its report or its cancel
  reg [3:0] op_valid;
  reg [3:0] op_dropped;
  reg [`AKG_QID_W-1:0] op_qid[0:3];
  wire replay = tp_cmt_valid && tp_cmt_replay;
  wire reported = op_valid[3] && !op_dropped[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_valid <= '0;
      op_dropped <= '0;
    end else begin
      op_valid <= {op_valid[2:0], tp_op_ready};
      op_dropped <= {op_dropped[2:0] | {3{replay}}, replay};
    end
    op_qid[0] <= fe_op_qid;
    for (int k = 1; k < 4; k++) op_qid[k] <= op_qid[k-1];
  end

  // Report every op four cycles after its grant with one outcome
  a_op_reported :
  assert property (tp_cmt_valid == reported);
  a_op_qid :
  assert property (reported |-> tp_cmt_qid == op_qid[3]);
  a_op_outcome :
  assert property (tp_cmt_valid |-> $onehot({t4_commit, t4_replay_any, t4_kill}));
  a_op_no_outcome :
  assert property (!tp_cmt_valid |-> !t4_commit && !t4_replay_any);
  a_change_committed :
  assert property (tp_ms_alloc_valid || tp_ms_merge_valid || (tp_wb_alloc_valid && tp_wb_alloc_wthru)
      |-> t4_commit);

  // Merge only into an entry with room for the target, and a write only into a dirty one
  a_merge_room :
  assert property (disable iff (!ms_rst_n) tp_ms_merge_valid |-> ms_ntgt[tp_ms_merge_idx] < 3'd4);
  a_merge_dirty :
  assert property (disable iff (!ms_rst_n)
      tp_ms_merge_valid && tp_ms_merge_write |-> ms_dirty[tp_ms_merge_idx]);

  // Bound an answered MSHR's fill commit, leaving out cycles owed to akg_data
  genvar e;

  generate
    for (e = 0; e < MSHRS; e = e + 1) begin : g_mshr
      reg pending;
      int age;
      wire answered = (wb_ms_r_valid && wb_ms_r_last && wb_ms_r_idx == e && ms_fetch[e]) ||
          (tp_ms_alloc_valid && tp_ms_alloc_idx == e && !tp_ms_alloc_fetch);

      always_ff @(posedge clk) begin
        if (!ms_rst_n) begin
          pending <= 1'b0;
          age <= 0;
        end else if (answered) begin
          pending <= 1'b1;
          age <= 0;
        end else if (pending) begin
          if (tp_fill_cmt_valid && tp_fill_cmt_idx == e) pending <= 1'b0;
          if (dt_hold_reg == '0) age <= age + 1;
        end
      end

      a_fill_bound :
      assert property (disable iff (!ms_rst_n) pending |-> ms_valid[e] && age < FREE_BOUND);
    end
  endgenerate

endmodule
