// MSHR progress proof harness
`include "akg_defs.vh"

module akg_mshr_formal #(
    parameter WAYS = 8,
    parameter SETS = 4,
    parameter MSHRS = 4,
    parameter GRANT_WAIT = 3,
    parameter REQUEST_BOUND = 12,
    parameter FREE_BOUND = 20
) (
    input wire clk,
    input wire t0_fill,
    input wire alloc_valid,
    input wire alloc_write,
    input wire alloc_full_line,
    input wire wb_fetch_ready,
    input wire wb_ms_r_valid,
    input wire [$clog2(MSHRS)-1:0] wb_ms_r_idx,
    input wire [1:0] wb_ms_r_resp,
    input wire [$clog2(MSHRS)-1:0] watch_mshr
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
      .tp_ms_alloc_noalloc(1'b0),
      .tp_ms_alloc_fetch(alloc_fetch),
      .tp_ms_alloc_write(alloc_write),
      .tp_ms_alloc_slot({`AKG_SLOT_W{1'b0}}),
      .tp_ms_merge_valid(1'b0),
      .tp_ms_merge_idx({MSHR_W{1'b0}}),
      .tp_ms_merge_write(1'b0),
      .tp_ms_merge_slot({`AKG_SLOT_W{1'b0}}),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_idx(ms_fill_idx),
      .ms_fill_line(),
      .ms_fill_way(),
      .ms_fill_dirty(),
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
  reg [3:0] grant_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !ms_fill_valid || grant_fill) grant_wait_reg <= 4'd0;
    else grant_wait_reg <= grant_wait_reg + 4'd1;
  end

  always @* begin
    if (rst_n) begin
      if (alloc_valid) assume (ms_free_valid && !cmt_fill);
      if (wb_ms_r_valid) assume (fetched_reg[wb_ms_r_idx]);
      if (ms_fill_valid && grant_wait_reg == GRANT_WAIT) assume (t0_fill);
    end
  end

  // Follow one entry from its answer to its free
  reg [MSHR_W-1:0] watch_reg;
  reg pending_reg;
  reg requested_reg;
  reg committed_reg;
  reg [5:0] age_reg;
  wire answered = (wb_ms_r_valid && r_last && wb_ms_r_idx == watch_reg) ||
      (alloc_valid && !alloc_fetch && ms_free_idx == watch_reg);
  wire presented = ms_fill_valid && ms_fill_idx == watch_reg;

  always @(posedge clk) watch_reg <= watch_mshr;

  always @* if (rst_n) assume (watch_mshr == watch_reg);

  always @(posedge clk) committed_reg <= cmt_fill && cmt_idx == watch_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      requested_reg <= 1'b0;
      age_reg <= 6'd0;
    end else if (answered) begin
      pending_reg <= 1'b1;
      requested_reg <= presented;
      age_reg <= 6'd0;
    end else if (pending_reg) begin
      if (!u_mshr.valid_reg[watch_reg]) pending_reg <= 1'b0;
      if (presented) requested_reg <= 1'b1;
      if (age_reg != 6'h3f) age_reg <= age_reg + 6'd1;
    end
  end

  // Request within REQUEST_BOUND, free within FREE_BOUND and only at the fill commit
  always @* begin
    if (rst_n && pending_reg) begin
      if (!requested_reg) assert (age_reg < REQUEST_BOUND);
      if (u_mshr.valid_reg[watch_reg]) assert (age_reg < FREE_BOUND);
      else assert (committed_reg);
    end
  end

  // Locate every entry in the fill queue and the fill pipe
  localparam PTR_W = $clog2(MSHRS);
  wire [PTR_W-1:0] queue_head = u_mshr.u_fill_queue.head_reg;
  wire [PTR_W:0] queue_count = u_mshr.u_fill_queue.count_reg;
  wire queue_out = u_mshr.u_fill_queue.out_valid_reg;
  wire [MSHR_W-1:0] queue_out_idx = u_mshr.u_fill_queue.out_data_reg;
  reg [2:0] queued[0:MSHRS-1];
  reg [2:0] piped[0:MSHRS-1];
  reg [PTR_W-1:0] slot;
  reg [PTR_W:0] watch_place;
  integer i;
  integer j;

  always @* begin
    watch_place = {(PTR_W + 1) {1'b0}};
    for (i = 0; i < MSHRS; i = i + 1) begin
      queued[i] = (queue_out && queue_out_idx == i) ? 3'd1 : 3'd0;
      piped[i] = 3'd0;
      for (j = 0; j < MSHRS; j = j + 1) begin
        slot = queue_head + j[PTR_W-1:0];
        if (j < queue_count && u_mshr.u_fill_queue.store_reg[slot] == i) begin
          queued[i] = queued[i] + 3'd1;
          if (i == watch_reg) watch_place = j[PTR_W:0];
        end
      end
      for (j = 0; j < 4; j = j + 1) if (fill_stage_reg[j] && fill_idx_reg[j] == i) piped[i] = piped[i] + 3'd1;
    end
  end

  // Cycles left until the watched entry is presented, then until it frees
  wire [3:0] wait_left = GRANT_WAIT[3:0] - grant_wait_reg;
  wire watch_out = queue_out && queue_out_idx == watch_reg;
  reg [7:0] request_left;
  reg [7:0] free_left;

  always @* begin
    request_left = 8'd0;
    if (!watch_out)
      request_left = (queue_out ? {4'd0, wait_left} + 8'd1 : 8'd1) + watch_place * (GRANT_WAIT + 1);
    free_left = request_left + GRANT_WAIT + 5;
    if (watch_out) free_left = {4'd0, wait_left} + 8'd5;
    for (j = 0; j < 4; j = j + 1) if (fill_stage_reg[j] && fill_idx_reg[j] == watch_reg) free_left = 4 - j;
  end

  // Queue and pipe invariants that make the bounds inductive
  reg settled_reg;

  always @(posedge clk) settled_reg <= u_mshr.reset_n_reg;

  always @* begin
    if (rst_n) begin
      assert (queue_count <= MSHRS);
      assert (u_mshr.u_fill_queue.tail_reg == queue_head + queue_count[PTR_W-1:0]);
      assert (grant_wait_reg <= GRANT_WAIT);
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
      if (pending_reg && !requested_reg) assert (queued[watch_reg] != 3'd0);
      if (pending_reg && requested_reg && u_mshr.valid_reg[watch_reg])
        assert (watch_out || piped[watch_reg] != 3'd0);
      if (pending_reg && !requested_reg) assert (age_reg + request_left < REQUEST_BOUND);
      if (pending_reg && u_mshr.valid_reg[watch_reg]) assert (age_reg + free_left < FREE_BOUND);
    end
  end

  // Keep the unit's own fill pipe equal to the tag pipe's
  always @* begin
    if (rst_n) begin
      if (fill_stage_reg[0]) assert (u_mshr.grant1_idx_reg == fill_idx_reg[0]);
      if (fill_stage_reg[1]) assert (u_mshr.grant2_idx_reg == fill_idx_reg[1]);
      if (fill_stage_reg[2]) assert (u_mshr.grant3_idx_reg == fill_idx_reg[2]);
      if (fill_stage_reg[3]) assert (u_mshr.cmt_idx_reg == fill_idx_reg[3]);
    end
  end

  // Keep the registered fill fields equal to those of the output entry
  always @* begin
    if (rst_n) begin
      assert (u_mshr.ms_fill_dirty == u_mshr.dirty_reg[queue_out_idx]);
      assert (u_mshr.ms_fill_resp == u_mshr.resp_reg[queue_out_idx]);
      assert (u_mshr.ms_fill_noalloc == u_mshr.noalloc_reg[queue_out_idx]);
    end
  end

endmodule
