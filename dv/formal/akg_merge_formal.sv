// MSHR write merge proof harness
`include "akg_defs.vh"

module akg_merge_formal #(
    parameter WAYS  = 8,
    parameter SETS  = 4,
    parameter MSHRS = 4
) (
    input wire clk,
    input wire t0_fill,
    input wire alloc_valid,
    input wire alloc_write,
    input wire alloc_full_line,
    input wire alloc_noalloc,
    input wire merge_valid,
    input wire [$clog2(MSHRS)-1:0] merge_idx,
    input wire merge_write,
    input wire wb_fetch_ready,
    input wire wb_ms_r_valid,
    input wire [$clog2(MSHRS)-1:0] wb_ms_r_idx,
    input wire [1:0] wb_ms_r_resp
);

  localparam MSHR_W = $clog2(MSHRS);

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  // Start the MSHR unit's own reset copy low with the port
  always @* if (init_reg) assume (!u_mshr.reset_n_reg);

  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire ms_fill_valid;
  wire [MSHR_W-1:0] ms_fill_idx;
  wire ms_fill_dirty;
  wire ms_fetch_valid;
  wire [MSHR_W-1:0] ms_fetch_idx;
  wire alloc_fetch = !(alloc_write && alloc_full_line);
  reg [MSHRS-1:0] fetched_reg;
  reg [MSHRS-1:0] first_reg;
  wire r_last = first_reg[wb_ms_r_idx];

  // Fill ops pass T0 to T4 in four cycles
  reg [3:0] fill_stage_reg;
  reg [MSHR_W-1:0] fill_idx_reg[0:3];
  wire grant_fill = t0_fill && ms_fill_valid;
  wire cmt_fill = fill_stage_reg[3];
  wire [MSHR_W-1:0] cmt_idx = fill_idx_reg[3];

  always @(posedge clk) begin
    if (!rst_n) fill_stage_reg <= 4'b0000;
    else fill_stage_reg <= {fill_stage_reg[2:0], grant_fill};
  end

  always @(posedge clk) begin
    fill_idx_reg[0] <= ms_fill_idx;
    fill_idx_reg[1] <= fill_idx_reg[0];
    fill_idx_reg[2] <= fill_idx_reg[1];
    fill_idx_reg[3] <= fill_idx_reg[2];
  end

  akg_mshr #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .tp_t1_valid(1'b0),
      .tp_t1_line({`AKG_LINE_W{1'b0}}),
      .ms_t2_hit(),
      .ms_t2_idx(),
      .ms_t2_closed(),
      .ms_t2_full(),
      .ms_t2_has_read(),
      .ms_t2_noalloc(),
      .ms_t2_rsv(),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .tp_ms_alloc_valid(alloc_valid),
      .tp_ms_alloc_idx(ms_free_idx),
      .tp_ms_alloc_line({`AKG_LINE_W{1'b0}}),
      .tp_ms_alloc_way({$clog2(WAYS) {1'b0}}),
      .tp_ms_alloc_noalloc(alloc_noalloc),
      .tp_ms_alloc_fetch(alloc_fetch),
      .tp_ms_alloc_write(alloc_write),
      .tp_ms_alloc_slot({`AKG_SLOT_W{1'b0}}),
      .tp_ms_merge_valid(merge_valid),
      .tp_ms_merge_idx(merge_idx),
      .tp_ms_merge_write(merge_write),
      .tp_ms_merge_slot({`AKG_SLOT_W{1'b0}}),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_idx(ms_fill_idx),
      .ms_fill_line(),
      .ms_fill_way(),
      .ms_fill_dirty(ms_fill_dirty),
      .ms_fill_resp(),
      .ms_fill_noalloc(),
      .tp_fill_grant(grant_fill),
      .tp_fill_cmt_valid(cmt_fill),
      .tp_fill_cmt_idx(cmt_idx),
      .ms_cmt_promote(),
      .ms_cmt_ntgt(),
      .ms_dt_fill_valid(),
      .ms_dt_fill_ntgt(),
      .ms_dt_fill_tgt_write(),
      .ms_dt_fill_tgt_slot(),
      .ms_dt_fill_resp(),
      .ms_dt_fill_data(),
      .ms_dt_fill_ue(),
      .ms_dt_fill_nofetch(),
      .ms_err_valid(),
      .ms_err_code(),
      .ms_err_addr(),
      .ms_fetch_valid(ms_fetch_valid),
      .ms_fetch_idx(ms_fetch_idx),
      .ms_fetch_taken(),
      .ms_fetch_taken_line(),
      .ms_fetch_kept_line(),
      .wb_fetch_ready(wb_fetch_ready),
      .wb_ms_r_valid(wb_ms_r_valid),
      .wb_ms_r_idx(wb_ms_r_idx),
      .wb_ms_r_last(r_last),
      .wb_ms_r_data({`AKG_BEAT_W{1'b0}}),
      .wb_ms_r_resp(wb_ms_r_resp)
  );

  // Track fetches sent and beats returned
  always @(posedge clk) begin
    if (!rst_n) begin
      fetched_reg <= {MSHRS{1'b0}};
      first_reg <= {MSHRS{1'b0}};
    end else begin
      if (ms_fetch_valid && wb_fetch_ready && u_mshr.valid_reg[ms_fetch_idx] &&
          u_mshr.fetch_reg[ms_fetch_idx])
        fetched_reg[ms_fetch_idx] <= 1'b1;
      if (wb_ms_r_valid) begin
        first_reg[wb_ms_r_idx] <= !r_last;
        if (r_last) fetched_reg[wb_ms_r_idx] <= 1'b0;
      end
    end
  end

  // Tag pipe and memory rules
  always @* begin
    if (rst_n) begin
      assume (alloc_valid + merge_valid + cmt_fill <= 1);
      if (alloc_valid) assume (ms_free_valid);
      if (alloc_noalloc) assume (!alloc_write);
      if (merge_valid)
        assume (u_mshr.valid_reg[merge_idx] && !u_mshr.closed_reg[merge_idx] &&
                !u_mshr.ntgt_reg[merge_idx][2]);
      if (merge_valid && merge_write)
        assume (!u_mshr.has_read_reg[merge_idx] && !u_mshr.noalloc_reg[merge_idx]);
      if (wb_ms_r_valid) assume (fetched_reg[wb_ms_r_idx]);
    end
  end

  // A write merge finds its entry dirty, and the offered entry's registered flag set
  always @* begin
    if (rst_n && merge_valid && merge_write) assert (u_mshr.dirty_reg[merge_idx]);
    if (rst_n && merge_valid && merge_write && merge_idx == ms_fill_idx) assert (ms_fill_dirty);
  end

  // Entry invariants that make the proof inductive
  integer i;

  always @* begin
    if (rst_n) begin
      for (i = 0; i < MSHRS; i = i + 1)
        if (u_mshr.valid_reg[i] && !u_mshr.has_read_reg[i] && !u_mshr.noalloc_reg[i])
          assert (u_mshr.dirty_reg[i]);
      assert (ms_fill_dirty == u_mshr.dirty_reg[ms_fill_idx]);
    end
  end

  // Locate every entry in the fill queue and the fill pipe
  localparam PTR_W = $clog2(MSHRS);
  wire [PTR_W-1:0] queue_head = u_mshr.u_fill_queue.head_reg;
  wire [PTR_W:0] queue_count = u_mshr.u_fill_queue.count_reg;
  wire queue_out = u_mshr.u_fill_queue.out_valid_reg;
  reg [2:0] queued[0:MSHRS-1];
  reg [2:0] piped[0:MSHRS-1];
  reg [PTR_W-1:0] slot;
  integer j;

  always @* begin
    for (i = 0; i < MSHRS; i = i + 1) begin
      queued[i] = (queue_out && ms_fill_idx == i) ? 3'd1 : 3'd0;
      piped[i] = 3'd0;
      for (j = 0; j < MSHRS; j = j + 1) begin
        slot = queue_head + j[PTR_W-1:0];
        if (j < queue_count && u_mshr.u_fill_queue.store_reg[slot] == i) queued[i] = queued[i] + 3'd1;
      end
      for (j = 0; j < 4; j = j + 1) if (fill_stage_reg[j] && fill_idx_reg[j] == i) piped[i] = piped[i] + 3'd1;
    end
  end

  // Queue and pipe invariants
  reg settled_reg;

  // The MSHR unit leaves reset a cycle after the port, through its own reset copy
  always @(posedge clk) settled_reg <= rst_n && u_mshr.reset_n_reg;

  always @* begin
    if (rst_n) begin
      assert (queue_count <= MSHRS);
      assert (u_mshr.u_fill_queue.tail_reg == queue_head + queue_count[PTR_W-1:0]);
      if (settled_reg) assert (ms_free_valid == !(&u_mshr.valid_reg));
      if (ms_free_valid) assert (!u_mshr.valid_reg[ms_free_idx]);
      for (i = 0; i < MSHRS; i = i + 1) begin
        assert (queued[i] <= 3'd1 && piped[i] <= 3'd1);
        if (queued[i] != 3'd0)
          assert (u_mshr.valid_reg[i] && !u_mshr.fetch_reg[i] && !u_mshr.closed_reg[i]);
        if (piped[i] != 3'd0)
          assert (u_mshr.valid_reg[i] && u_mshr.closed_reg[i] && !u_mshr.fetch_reg[i]);
        if (u_mshr.valid_reg[i] && u_mshr.closed_reg[i]) assert (piped[i] != 3'd0);
        if (fetched_reg[i]) assert (u_mshr.valid_reg[i] && u_mshr.fetch_reg[i]);
        if (first_reg[i]) assert (fetched_reg[i]);
      end
    end
  end

endmodule
