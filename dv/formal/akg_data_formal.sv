// Data write landing proof harness
`include "akg_defs.vh"

module akg_data_formal #(
    parameter WAYS = 8,
    parameter SETS = 4,
    parameter MSHRS = 4,
    parameter WBUFS = 2,
    parameter BUBBLE_DELAY = 5,
    parameter LAND_BOUND = 7,
    parameter REISSUE_BOUND = 7,
    parameter FREE_WAIT = 6
) (
    input wire clk,
    input wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data,
    input wire [63:0] fe_wdb_rd_strb,
    input wire [1:0] fe_wdb_rd_ue,
    input wire ms_dt_fill_valid,
    input wire [2:0] ms_dt_fill_ntgt,
    input wire [3:0] ms_dt_fill_tgt_write,
    input wire [4*`AKG_SLOT_W-1:0] ms_dt_fill_tgt_slot,
    input wire [1:0] ms_dt_fill_resp,
    input wire [`AKG_LINE_BITS-1:0] ms_dt_fill_data,
    input wire [7:0] ms_dt_fill_ue,
    input wire ms_dt_fill_nofetch,
    input wire tp_dop_valid,
    input wire [`AKG_DOP_W-1:0] tp_dop_kind,
    input wire [$clog2(SETS)-1:0] tp_dop_set,
    input wire [$clog2(WAYS)-1:0] tp_dop_way,
    input wire [`AKG_SLOT_W-1:0] tp_dop_slot,
    input wire tp_dop_write,
    input wire [1:0] tp_dop_half,
    input wire [1:0] tp_dop_half_full,
    input wire [1:0] tp_dop_resp,
    input wire [$clog2(MSHRS)-1:0] tp_dop_mshr,
    input wire [$clog2(WBUFS)-1:0] tp_dop_wbuf,
    input wire tp_dop_noalloc,
    input wire [33-$clog2(SETS):0] tp_dop_tag,
    input wire tp_dop_dirty,
    input wire [`AKG_LINE_BITS-1:0] wb_dt_rd_data,
    input wire [1:0] wb_dt_rd_ue,
    input wire wb_dt_rd_wait,
    input wire wb_dt_cmp_valid,
    input wire [`AKG_SLOT_W-1:0] wb_dt_cmp_slot,
    input wire [1:0] wb_dt_cmp_resp,
    input wire tp_rt_ready,
    input wire tp_rt_done_valid,
    input wire tp_rt_done_retry,
    input wire tp_rt_done_wb,
    input wire pick_first,
    input wire pick_second
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam ROW_W = SET_W + WAY_W;
  localparam WQ_DEPTH = 16;
  localparam WQ_W = 4;
  localparam FILL_DEPTH = 8;
  localparam FILL_W = 3;
  localparam SOURCES = 4 + FILL_DEPTH;

  // Reset in the first cycle
  reg init_reg = 1'b1;
  wire rst_n = !init_reg;

  always @(posedge clk) init_reg <= 1'b0;

  wire dt_init_done;
  wire dt_hold_req;

  akg_data #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .dt_ret_valid(),
      .dt_ret_write(),
      .dt_ret_slot(),
      .dt_ret_resp(),
      .dt_ret_data(),
      .dt_wdb_rd_valid(),
      .dt_wdb_rd_slot(),
      .fe_wdb_rd_data(fe_wdb_rd_data),
      .fe_wdb_rd_strb(fe_wdb_rd_strb),
      .fe_wdb_rd_ue(fe_wdb_rd_ue),
      .ms_dt_fill_valid(ms_dt_fill_valid),
      .ms_dt_fill_ntgt(ms_dt_fill_ntgt),
      .ms_dt_fill_tgt_write(ms_dt_fill_tgt_write),
      .ms_dt_fill_tgt_slot(ms_dt_fill_tgt_slot),
      .ms_dt_fill_resp(ms_dt_fill_resp),
      .ms_dt_fill_data(ms_dt_fill_data),
      .ms_dt_fill_ue(ms_dt_fill_ue),
      .ms_dt_fill_nofetch(ms_dt_fill_nofetch),
      .tp_dop_valid(tp_dop_valid),
      .tp_dop_cmt_valid(tp_dop_valid),
      .tp_dop_sys(1'b0),
      .tp_dop_kind(tp_dop_kind),
      .tp_dop_set(tp_dop_set),
      .tp_dop_way(tp_dop_way),
      .tp_dop_slot(tp_dop_slot),
      .tp_dop_write(tp_dop_write),
      .tp_dop_half(tp_dop_half),
      .tp_dop_half_full(tp_dop_half_full),
      .tp_dop_resp(tp_dop_resp),
      .tp_dop_mshr(tp_dop_mshr),
      .tp_dop_wbuf(tp_dop_wbuf),
      .tp_dop_noalloc(tp_dop_noalloc),
      .tp_dop_tag(tp_dop_tag),
      .tp_dop_dirty(tp_dop_dirty),
      .dt_hold_req(dt_hold_req),
      .dt_init_done(dt_init_done),
      .dt_wb_valid(),
      .dt_wb_idx(),
      .dt_wb_data(),
      .dt_wb_strb(),
      .dt_wb_poison(),
      .dt_wb_drop(),
      .dt_wb_words(),
      .dt_wb_rd_valid(),
      .dt_wb_rd_idx(),
      .wb_dt_rd_data(wb_dt_rd_data),
      .wb_dt_rd_ue(wb_dt_rd_ue),
      .wb_dt_rd_wait(wb_dt_rd_wait),
      .wb_dt_cmp_valid(wb_dt_cmp_valid),
      .wb_dt_cmp_slot(wb_dt_cmp_slot),
      .wb_dt_cmp_resp(wb_dt_cmp_resp),
      .dt_wb_cmp_ready(),
      .dt_err_valid(),
      .dt_err_code(),
      .dt_err_addr(),
      .dt_rt_valid(),
      .dt_rt_set(),
      .dt_rt_way(),
      .dt_rt_tag(),
      .dt_rt_any(),
      .dt_rt_room(),
      .tp_rt_ready(tp_rt_ready),
      .tp_rt_done_valid(tp_rt_done_valid),
      .tp_rt_done_retry(tp_rt_done_retry),
      .tp_rt_done_wb(tp_rt_done_wb),
      .rg_scrub_enable(1'b1),
      .rg_scrub_interval(`AKG_SCRUB_INTERVAL_MIN)
  );

  // Record the recent bubble requests
  reg [BUBBLE_DELAY-1:0] hold_history_reg;

  always @(posedge clk) begin
    if (!rst_n) hold_history_reg <= {BUBBLE_DELAY{1'b0}};
    else hold_history_reg <= {hold_history_reg[BUBBLE_DELAY-2:0], dt_hold_req};
  end

  // Keep the one rule of the tag pipe that the proof needs
  // A bubble request holds T0 in the next cycle, so no data op reaches D0 five cycles after it.
  always @* if (rst_n && hold_history_reg[BUBBLE_DELAY-1]) assume (!tp_dop_valid);

  // Count the cycles a ready head waits
  wire head_ready = u_data.wq_head_ready;
  wire land = u_data.land_go;
  reg [3:0] wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !head_ready || land) wait_reg <= 4'd0;
    else if (wait_reg != 4'hf) wait_reg <= wait_reg + 4'd1;
  end

  // Count the cycles a deferred head waits
  wire head_deferred = u_data.wq_head_valid && u_data.wq_head_defer;
  reg [3:0] defer_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || !head_deferred || u_data.reissue) defer_wait_reg <= 4'd0;
    else if (defer_wait_reg != 4'hf) defer_wait_reg <= defer_wait_reg + 4'd1;
  end

  // Count the forwards since a write-back row reported its wait
  wire forward = u_data.dt_wb_rd_valid;
  reg [3:0] fwd_run_reg;

  always @(posedge clk) begin
    if (!rst_n) fwd_run_reg <= 4'd0;
    else if (forward && (wb_dt_rd_wait || fwd_run_reg != 4'd0) && fwd_run_reg != 4'hf)
      fwd_run_reg <= fwd_run_reg + 4'd1;
    else if (!forward) fwd_run_reg <= 4'd0;
  end

  // Follow two pushes to one row
  // An entry's commit time is its push cycle, or three cycles before it for a rewrite. Only the
  // order of the two times matters, so the age of the first saturates at four. A tracked push is
  // forgotten once its entry is pushed again, as the checker then overwrites its commit time.
  wire push = u_data.wq_push_valid;
  wire push_rewrite = u_data.wq_push_rewrite;
  wire [WQ_W-1:0] push_idx = u_data.wq_tail_idx;
  wire [ROW_W-1:0] push_row = u_data.wq_push_row;
  wire [WQ_W-1:0] land_idx = u_data.wq_head_idx;
  wire [ROW_W-1:0] land_row = u_data.wq_head_row;
  wire [2:0] push_age = push_rewrite ? 3'd3 : 3'd0;

  reg first_valid_reg;
  reg first_live_reg;
  reg first_landed_reg;
  reg [WQ_W-1:0] first_idx_reg;
  reg [ROW_W-1:0] pair_row_reg;
  reg [2:0] first_age_reg;
  reg second_valid_reg;
  reg second_live_reg;
  reg second_landed_reg;
  reg [WQ_W-1:0] second_idx_reg;
  reg second_later_reg;
  reg second_earlier_reg;

  wire first_take = push && pick_first && !first_valid_reg;
  wire second_take = push && pick_second && first_valid_reg && !second_valid_reg &&
      (push_row == pair_row_reg);
  wire first_lands = land && first_live_reg && (land_idx == first_idx_reg);
  wire second_lands = land && second_live_reg && (land_idx == second_idx_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      first_valid_reg <= 1'b0;
      first_live_reg <= 1'b0;
      first_landed_reg <= 1'b0;
      second_valid_reg <= 1'b0;
      second_live_reg <= 1'b0;
      second_landed_reg <= 1'b0;
    end else begin
      if (first_take) begin
        first_valid_reg <= 1'b1;
        first_live_reg <= 1'b1;
        first_idx_reg <= push_idx;
        pair_row_reg <= push_row;
        first_age_reg <= push_age + 3'd1;
      end else begin
        if (first_age_reg < 3'd4) first_age_reg <= first_age_reg + 3'd1;
        if (push && push_idx == first_idx_reg) first_live_reg <= 1'b0;
        if (first_lands) first_landed_reg <= 1'b1;
      end
      if (second_take) begin
        second_valid_reg <= 1'b1;
        second_live_reg <= 1'b1;
        second_idx_reg <= push_idx;
        second_later_reg <= first_age_reg > push_age;
        second_earlier_reg <= first_age_reg < push_age;
      end else begin
        if (push && push_idx == second_idx_reg) second_live_reg <= 1'b0;
        if (second_lands) second_landed_reg <= 1'b1;
      end
    end
  end

  // Locate the work queue entries
  wire [WQ_DEPTH-1:0] valid_reg = u_data.u_wq.valid_reg;
  wire [WQ_DEPTH-1:0] valid_now = u_data.u_wq.valid_now;
  wire [WQ_DEPTH-1:0] head_sel = u_data.u_wq.head_sel_reg;
  wire [WQ_DEPTH-1:0] tail_base = u_data.u_wq.tail_base_reg;
  wire [WQ_W-1:0] head_index = u_data.u_wq.head_index;
  reg [WQ_W-1:0] tail_base_index;
  reg [WQ_W:0] base_count;
  reg [WQ_W-1:0] place;
  reg [WQ_W-1:0] first_place;
  reg [WQ_W-1:0] second_place;
  reg [3:0] requests;
  reg [3:0] run;
  reg running;
  integer i;

  always @* begin
    tail_base_index = {WQ_W{1'b0}};
    for (i = 0; i < WQ_DEPTH; i = i + 1)
      if (tail_base[i]) tail_base_index = tail_base_index | i[WQ_W-1:0];
    base_count = {u_data.u_wq.tail_wrap_reg, tail_base_index} -
        {u_data.u_wq.head_wrap_reg, head_index};
    first_place = first_idx_reg - head_index;
    second_place = second_idx_reg - head_index;
    requests = {3'd0, dt_hold_req};
    for (i = 0; i < BUBBLE_DELAY; i = i + 1) requests = requests + {3'd0, hold_history_reg[i]};
    run = {3'd0, dt_hold_req};
    running = dt_hold_req;
    for (i = 0; i < BUBBLE_DELAY; i = i + 1) begin
      running = running && hold_history_reg[i];
      run = run + {3'd0, running};
    end
  end

  // Check the queue, head and credit invariants
  always @* begin
    if (rst_n) begin
      assert (head_sel != {WQ_DEPTH{1'b0}});
      assert ((head_sel & (head_sel - 1'b1)) == {WQ_DEPTH{1'b0}});
      assert (tail_base != {WQ_DEPTH{1'b0}});
      assert ((tail_base & (tail_base - 1'b1)) == {WQ_DEPTH{1'b0}});
      assert (u_data.u_wq.data_sel_reg == head_sel);
      assert (base_count <= WQ_DEPTH);
      if (u_data.u_wq.push_reg) assert (base_count < WQ_DEPTH);
      for (i = 0; i < WQ_DEPTH; i = i + 1) begin
        place = i[WQ_W-1:0] - head_index;
        assert (valid_reg[i] == ({1'b0, place} < base_count));
        if (valid_now[i] && u_data.u_wq.defer_now[i])
          assert (u_data.u_wq.kind_reg[i] == `AKG_DOP_READ ||
              u_data.u_wq.kind_reg[i] == `AKG_DOP_WRITE ||
              u_data.u_wq.kind_reg[i] == `AKG_DOP_EVICT);
      end
      assert (u_data.u_wq.head_valid_reg == |(valid_reg & head_sel));
      assert (u_data.u_wq.head_defer_reg == |(u_data.u_wq.defer_reg & head_sel));
      assert (u_data.u_wq.head_ready_reg == |(valid_reg & ~u_data.u_wq.defer_reg &
          u_data.u_wq.ready_reg & ~u_data.u_wq.cancel_reg & head_sel));
      assert (u_data.u_wq.head_cancel_reg == |(valid_reg & ~u_data.u_wq.defer_reg &
          u_data.u_wq.cancel_reg & head_sel));
      if (u_data.u_wq.head_valid_reg) begin
        assert (u_data.u_wq.head_halves_reg == u_data.u_wq.halves_reg[head_index]);
        assert (u_data.u_wq.head_kind_reg == u_data.u_wq.kind_reg[head_index]);
        assert (u_data.u_wq.head_write_reg == (u_data.u_wq.kind_reg[head_index] == `AKG_DOP_WRITE));
        assert (u_data.u_wq.head_half_reg == u_data.u_wq.half_reg[head_index]);
        assert (u_data.u_wq.head_half_full_reg == u_data.u_wq.half_full_reg[head_index]);
      end
      if (!dt_init_done)
        assert (valid_reg == {WQ_DEPTH{1'b0}} && !u_data.u_wq.push_reg && !dt_hold_req);
      assert (u_data.u_hold.credit_reg <= requests);
      assert (u_data.wq_count <= 5'd8 + {1'b0, run});
    end
  end

  // Tie every pending data update to a waiting queue entry
  // A WRITE or landing FILL in D1 to D3, and every fill that has not finished, owns an entry that
  // is valid and neither deferred, ready nor cancelled.
  wire [WQ_DEPTH-1:0] open_entries = valid_now & ~u_data.u_wq.defer_now & ~u_data.u_wq.ready_now &
      ~u_data.u_wq.cancel_now;
  wire [FILL_DEPTH-1:0] fill_head_sel = u_data.u_fill.head_sel_reg;
  wire [FILL_W-1:0] fill_head = u_data.u_fill.head_index;
  wire [FILL_W:0] fill_count = u_data.u_fill.count_now;
  reg [FILL_W-1:0] fill_place;
  wire d1_fill = u_data.u_stage.d1_valid_reg && (u_data.u_stage.d1_kind_reg == `AKG_DOP_FILL);
  wire d2_fill = u_data.u_stage.d2_valid_reg && (u_data.u_stage.d2_kind_reg == `AKG_DOP_FILL);
  wire [FILL_W+1:0] fills_held = {1'b0, fill_count} + {{(FILL_W + 1) {1'b0}}, d1_fill} +
      {{(FILL_W + 1) {1'b0}}, d2_fill};
  reg [SOURCES-1:0] source_valid;
  reg [WQ_W-1:0] source_idx[0:SOURCES-1];
  integer j;

  // List the sources
  always @* begin
    source_valid[0] = (u_data.u_stage.d1_valid_reg && (u_data.u_stage.d1_kind_reg == `AKG_DOP_WRITE)) ||
        (d1_fill && u_data.u_stage.d1_land_reg);
    source_idx[0] = u_data.u_stage.d1_land_idx_reg;
    source_valid[1] = u_data.u_stage.d2_write || (d2_fill && u_data.u_stage.d2_land_reg);
    source_idx[1] = u_data.u_stage.d2_land_idx_reg;
    source_valid[2] = u_data.merge_valid && !u_data.merge_rewrite;
    source_idx[2] = u_data.merge_idx;
    source_valid[3] = u_data.u_fill.done_valid_reg;
    source_idx[3] = u_data.u_fill.done_idx_reg;
    for (i = 0; i < FILL_DEPTH; i = i + 1) begin
      fill_place = i[FILL_W-1:0] - fill_head;
      source_valid[4+i] = {1'b0, fill_place} < fill_count && u_data.u_fill.land_reg[i] &&
          !(fill_place == {FILL_W{1'b0}} && u_data.u_fill.done_reg);
      source_idx[4+i] = u_data.u_fill.land_idx_reg[i];
    end
  end

  always @* begin
    if (rst_n) begin
      assert (fill_head_sel != {FILL_DEPTH{1'b0}} &&
          (fill_head_sel & (fill_head_sel - 1'b1)) == {FILL_DEPTH{1'b0}});
      assert (fills_held <= 5'd2 + {1'b0, run});
      assert (u_data.u_fill.head_valid_reg == (fill_count != 4'd0));
      if (fill_count == 4'd0)
        assert (!u_data.u_fill.done_reg && u_data.u_fill.inflight_reg == 2'd0 &&
            u_data.u_fill.track_reg == 3'd0 && !u_data.u_fill.retire_reg);
      assert (u_data.u_fill.inflight_reg == {1'b0, u_data.u_fill.track_reg[0]} +
          {1'b0, u_data.u_fill.track_reg[1]} + {1'b0, u_data.u_fill.track_reg[2]});
      if (u_data.u_fill.done_reg)
        assert (u_data.u_fill.track_reg == 3'd0 && !u_data.u_fill.walking);
      if (u_data.u_fill.retire_reg) assert (u_data.u_fill.done_reg);
      for (i = 0; i < SOURCES; i = i + 1) begin
        if (source_valid[i]) assert (open_entries[source_idx[i]]);
        for (j = i + 1; j < SOURCES; j = j + 1)
          if (source_valid[i] && source_valid[j]) assert (source_idx[i] != source_idx[j]);
      end
    end
  end

  // Keep the tracked pushes in queue order
  // A deferred READ or EVICT leaves the queue without landing.
  wire first_queued = valid_now[first_idx_reg] && !(u_data.u_wq.defer_now[first_idx_reg] &&
      u_data.u_wq.kind_reg[first_idx_reg] != `AKG_DOP_WRITE);
  wire second_queued = valid_now[second_idx_reg] && !(u_data.u_wq.defer_now[second_idx_reg] &&
      u_data.u_wq.kind_reg[second_idx_reg] != `AKG_DOP_WRITE);

  always @* begin
    if (rst_n) begin
      if (first_valid_reg) assert (first_age_reg <= 3'd4);
      if (first_live_reg || first_landed_reg) assert (first_valid_reg);
      if (second_live_reg || second_landed_reg) assert (second_valid_reg);
      if (first_landed_reg) assert (first_age_reg == 3'd4);
      if (first_live_reg && first_landed_reg) assert (!valid_now[first_idx_reg]);
      if (second_live_reg && second_landed_reg) assert (!valid_now[second_idx_reg]);
      if (first_live_reg && !first_landed_reg && valid_now[first_idx_reg])
        assert (u_data.u_wq.row_now[first_idx_reg] == pair_row_reg);
      if (second_live_reg && !second_landed_reg && valid_now[second_idx_reg])
        assert (u_data.u_wq.row_now[second_idx_reg] == pair_row_reg);
      if (second_valid_reg) assert (first_valid_reg);
      if (second_landed_reg && first_live_reg)
        assert (first_landed_reg || !valid_now[first_idx_reg]);
      if (first_live_reg && second_live_reg && !first_landed_reg && !second_landed_reg &&
          valid_now[first_idx_reg] && valid_now[second_idx_reg]) begin
        assert (first_place < second_place);
        if (first_queued && second_queued) assert (second_later_reg);
      end
      if (first_landed_reg && second_live_reg && !second_landed_reg && second_queued)
        assert (second_later_reg);
    end
  end

  // Bound the wait of a ready head and land the writes to a row in commit order
  always @* begin
    if (rst_n) begin
      assert (wait_reg < LAND_BOUND);
      assert (defer_wait_reg < REISSUE_BOUND);
      if (forward) assert (fwd_run_reg < FREE_WAIT);
      if (first_lands) begin
        assert (land_row == pair_row_reg);
        assert (!first_landed_reg);
        if (second_landed_reg) assert (second_earlier_reg);
      end
      if (second_lands) begin
        assert (land_row == pair_row_reg);
        assert (!second_landed_reg);
        if (first_landed_reg) assert (second_later_reg);
      end
    end
  end

endmodule
