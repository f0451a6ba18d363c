// Write trackers, data assembly and B channel
`include "akg_defs.vh"

module akg_front_write #(
    parameter PARTS = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      aw_valid,
    input  wire [    `AKG_SID_W-1:0] aw_id,
    input  wire [   `AKG_ADDR_W-1:0] aw_addr,
    input  wire [               7:0] aw_len,
    input  wire [               1:0] aw_burst,
    input  wire [               4:0] aw_user,
    input  wire                      aw_geom_bad,
    input  wire [               2:0] aw_geom_size,
    input  wire [               8:0] aw_geom_region_mask,
    output wire                      aw_pop,
    input  wire                      w_valid,
    input  wire [   `AKG_BEAT_W-1:0] w_data,
    input  wire [              31:0] w_strb,
    input  wire                      w_last,
    output wire                      w_pop,
    output wire                      req_valid,
    output wire [   `AKG_LINE_W-1:0] req_line,
    output wire [   `AKG_PART_W-1:0] req_part,
    output wire [   `AKG_PART_W-1:0] req_alloc_part,
    output wire                      req_stash,
    output wire [   `AKG_SLOT_W-1:0] req_slot,
    output wire [               1:0] req_half,
    output wire [               1:0] req_half_full,
    input  wire                      grant,
    input  wire                      ret_valid,
    input  wire [   `AKG_SLOT_W-1:0] ret_slot,
    input  wire [               1:0] ret_resp,
    input  wire                      dt_wdb_rd_valid,
    input  wire [   `AKG_SLOT_W-1:0] dt_wdb_rd_slot,
    output wire [`AKG_LINE_BITS-1:0] fe_wdb_rd_data,
    output wire [              63:0] fe_wdb_rd_strb,
    output wire [               1:0] fe_wdb_rd_ue,
    output wire [    `AKG_SID_W-1:0] s_axi_bid,
    output wire [               1:0] s_axi_bresp,
    output wire                      s_axi_bvalid,
    input  wire                      s_axi_bready,
    output wire                      err_valid,
    output wire [   `AKG_ADDR_W-1:0] err_addr,
    input  wire                      err_ready,
    output wire                      wdb_err_valid,
    output wire [    `AKG_ERR_W-1:0] wdb_err_code,
    output wire [   `AKG_ADDR_W-1:0] wdb_err_addr
);

  localparam TRKS = 32;
  localparam TRK_W = 5;
  localparam SLOTS = `AKG_SLOTS;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam SID_W = `AKG_SID_W;
  localparam ADDR_W = `AKG_ADDR_W;
  localparam LINE_W = `AKG_LINE_W;
  localparam LINE_BITS = `AKG_LINE_BITS;
  localparam STRB_W = LINE_BITS / 8;
  localparam WORDS = LINE_BITS / 64 + 1;
  localparam ROW_W = WORDS * 72;
  localparam [3:0] RAM_ID = 4'd2;
  localparam PART_W = `AKG_PART_W;
  // Staged op: tracker, slot, line, touched halves, full halves
  localparam STG_W = TRK_W + SLOT_W + LINE_W + 4;
  // Released op: line, partition, allocating partition, stash, slot, halves
  localparam OP_W = LINE_W + 2 * PART_W + 1 + SLOT_W + 4;
  localparam [2:0] PARTS_LIMIT = PARTS[2:0];

  // Tracker state
  reg [TRKS-1:0] active_reg;
  reg [TRKS-1:0] head_reg;
  reg [TRKS-1:0] tail_reg;
  reg [TRKS-1:0] has_succ_reg;
  reg [TRKS-1:0] err_reg;
  reg [TRKS-1:0] wlast_reg;
  reg [TRKS-1:0] released_reg;
  reg [TRKS-1:0] pend_zero_reg;
  reg [TRK_W-1:0] succ_reg[0:TRKS-1];
  reg [6:0] pend_reg[0:TRKS-1];
  reg [1:0] resp_reg[0:TRKS-1];
  reg [SID_W-1:0] id_reg[0:TRKS-1];
  reg [ADDR_W-1:0] addr_reg[0:TRKS-1];
  reg [7:0] len_reg[0:TRKS-1];
  reg [2:0] size_reg[0:TRKS-1];
  reg [1:0] burst_reg[0:TRKS-1];
  reg [8:0] region_reg[0:TRKS-1];
  reg [4:0] user_reg[0:TRKS-1];
  reg [TRKS-1:0] rr_mask_reg;

  // Acceptance order of trackers
  reg [TRK_W-1:0] order_reg[0:TRKS-1];
  reg [TRK_W:0] order_tail_reg;
  reg [TRK_W:0] order_w_reg;
  reg [TRK_W-1:0] order_w_trk_reg;
  reg [TRK_W:0] order_rel_reg;
  reg [TRK_W-1:0] rel_trk_reg;
  reg [TRKS-1:0] rel_onehot_reg;

  // Burst being assembled
  reg w_busy_reg;
  reg [TRK_W-1:0] w_trk_reg;
  reg [ADDR_W-1:0] w_addr_reg;
  reg [7:0] w_beat_reg;
  reg [7:0] w_len_reg;
  reg [2:0] w_size_reg;
  reg [1:0] w_burst_reg;
  reg [8:0] w_region_reg;
  reg w_discard_reg;
  reg w_over_reg;
  reg w_newop_reg;

  // Line assembly register
  reg asm_valid_reg;
  reg asm_complete_reg;
  reg [TRK_W-1:0] asm_trk_reg;
  (* keep *) reg [TRK_W-1:0] asm_trk_stage_reg;
  (* keep *) reg [TRK_W-1:0] asm_trk_slot_reg;
  reg [SLOT_W-1:0] asm_slot_reg;
  reg [LINE_W-1:0] asm_line_reg;
  reg [LINE_BITS-1:0] asm_data_reg;
  reg [STRB_W-1:0] asm_strb_reg;

  // Staged ops waiting for release
  reg [STG_W-1:0] stg_reg[0:SLOTS-1];
  reg [SLOT_W:0] stg_rd_reg;
  reg [SLOT_W:0] stg_wr_reg;
  reg stg_empty_reg;
  reg stg_one_reg;
  reg [TRK_W-1:0] stg_head_trk_reg;
  reg [TRK_W-1:0] slot_trk_reg[0:SLOTS-1];

  // B output and error event
  reg b_valid_reg;
  reg [SID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;
  reg b_free_valid_reg;
  reg [TRK_W-1:0] b_free_idx_reg;

  // Completion taken from the return port
  reg cmp_valid_reg;
  reg [TRK_W-1:0] cmp_trk_reg;
  reg [1:0] cmp_resp_reg;
  reg err_valid_reg;
  reg [ADDR_W-1:0] err_addr_reg;

  integer i;

  // Allocate trackers
  wire trk_valid;
  wire [TRK_W-1:0] trk_idx;
  wire b_pick;
  wire [TRK_W-1:0] b_idx;

  akg_front_freelist #(
      .DEPTH(TRKS),
      .IDX_W(TRK_W)
  ) u_trk_free (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid(trk_valid),
      .out_idx(trk_idx),
      .pop(aw_pop),
      .push(b_pick),
      .push_idx(b_idx)
  );

  wire part_bad = ({1'b0, aw_user[1:0]} >= PARTS_LIMIT);
  wire stash_bad = aw_user[2] && ({1'b0, aw_user[4:3]} >= PARTS_LIMIT);
  wire aw_bad = aw_geom_bad || part_bad || stash_bad;

  assign aw_pop = aw_valid && trk_valid;

  // Link a new tracker behind the youngest tracker of its ID
  reg [TRKS-1:0] link_match;
  always @(*) begin
    for (i = 0; i < TRKS; i = i + 1) begin
      link_match[i] = active_reg[i] && tail_reg[i] && (id_reg[i] == aw_id);
    end
  end
  wire link_any = |link_match;

  // Load the next burst for W
  // The tracker at the W pointer is kept in a register, so that the field lookups of a load start
  // from flops instead of behind the order table.
  wire order_w_avail = (order_w_reg != order_tail_reg);
  wire [TRK_W-1:0] load_trk = order_w_trk_reg;

  // Locate the beat
  wire [4:0] bytes_mask = ~(5'h1f << w_size_reg);
  wire [4:0] lane_hi = w_addr_reg[4:0] | bytes_mask;
  reg [31:0] lane_mask;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      lane_mask[i] = (i[4:0] >= w_addr_reg[4:0]) && (i[4:0] <= lane_hi);
    end
  end
  wire [31:0] beat_strb = w_strb & lane_mask;

  // Consume a beat
  wire discard = w_discard_reg || w_over_reg;
  wire slot_valid;
  wire [SLOT_W-1:0] slot_idx;
  wire w_take = w_busy_reg && w_valid && (discard || !w_newop_reg || slot_valid);
  wire beat_end = (w_beat_reg == w_len_reg);
  wire early = w_last && !beat_end && !w_over_reg;
  wire late = !w_last && beat_end && !w_over_reg;
  wire asm_beat = w_take && !discard;
  wire new_op = asm_beat && w_newop_reg;
  wire w_done = w_take && w_last;
  wire w_load = (!w_busy_reg || w_done) && order_w_avail;

  assign w_pop = w_take;

  // Step the beat address
  // Legal bursts stay inside their 4 KB page, so only the low 12 bits move.
  wire [11:0] size_bytes = 12'd1 << w_size_reg;
  wire [11:0] aligned_addr = w_addr_reg[11:0] & ~(size_bytes - 12'd1);
  wire [11:0] incr_addr = aligned_addr + size_bytes;
  wire [11:0] wrap_mask = {3'd0, w_region_reg};
  wire [11:0] next_addr12 = (w_burst_reg == `AKG_BURST_FIXED) ? w_addr_reg[11:0] :
      ((w_burst_reg == `AKG_BURST_WRAP) ? ((w_addr_reg[11:0] & ~wrap_mask) | (incr_addr & wrap_mask)) :
       incr_addr);
  wire next_newop = (next_addr12[11:6] != w_addr_reg[11:6]);

  // Flush the assembly register
  wire flush = asm_valid_reg && (asm_complete_reg || new_op);
  wire [1:0] flush_half = {|asm_strb_reg[63:32], |asm_strb_reg[31:0]};
  wire [1:0] flush_full = {&asm_strb_reg[63:32], &asm_strb_reg[31:0]};

  // Merge the beat into its half-line
  reg [LINE_BITS-1:0] merged_data;
  reg [STRB_W-1:0] merged_strb;
  always @(*) begin
    merged_data = new_op ? {LINE_BITS{1'b0}} : asm_data_reg;
    merged_strb = new_op ? {STRB_W{1'b0}} : asm_strb_reg;
    for (i = 0; i < 32; i = i + 1) begin
      if (beat_strb[i]) begin
        if (w_addr_reg[5]) begin
          merged_data[256+8*i+:8] = w_data[8*i+:8];
          merged_strb[32+i] = 1'b1;
        end else begin
          merged_data[8*i+:8] = w_data[8*i+:8];
          merged_strb[i] = 1'b1;
        end
      end
    end
  end

  // Encode data words and the strobe word
  wire [ROW_W-1:0] asm_row;

  akg_data_row_enc #(
      .WORDS(WORDS)
  ) u_enc (
      .data({asm_strb_reg, asm_data_reg}),
      .row (asm_row)
  );

  // Write and read the write data buffer
  // The check sits in the RAM's second cycle, in place of its output register.
  wire [ROW_W-1:0] wdb_row;
  wire [WORDS-1:0] wdb_single;
  wire [WORDS-1:0] wdb_double;
  reg wdb_read1_reg;
  reg wdb_read2_reg;
  reg [SLOT_W-1:0] wdb_slot1_reg;
  reg [SLOT_W-1:0] wdb_slot2_reg;

  akg_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ROW_W),
      .READ_REG(0)
  ) u_wdb (
      .clk(clk),
      .rd_en(dt_wdb_rd_valid),
      .rd_addr(dt_wdb_rd_slot),
      .rd_data(wdb_row),
      .wr_en(flush),
      .wr_addr(asm_slot_reg),
      .wr_data(asm_row)
  );

  akg_buf_dec #(
      .WORDS(WORDS)
  ) u_dec (
      .clk(clk),
      .load(wdb_read1_reg),
      .row(wdb_row),
      .data({fe_wdb_rd_strb, fe_wdb_rd_data}),
      .single_error(wdb_single),
      .double_error(wdb_double)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wdb_read1_reg <= 1'b0;
      wdb_read2_reg <= 1'b0;
    end else begin
      wdb_read1_reg <= dt_wdb_rd_valid;
      wdb_read2_reg <= wdb_read1_reg;
    end
  end

  always @(posedge clk) begin
    wdb_slot1_reg <= dt_wdb_rd_slot;
    wdb_slot2_reg <= wdb_slot1_reg;
  end

  // Mark halves with an uncorrectable word
  // A bad strobe word spoils both halves.
  wire wdb_strb_bad = wdb_double[WORDS-1];
  wire wdb_ue = |wdb_double;
  wire wdb_ce = |wdb_single;

  assign fe_wdb_rd_ue = {
    wdb_strb_bad || (|wdb_double[WORDS-2:(WORDS-1)/2]),
    wdb_strb_bad || (|wdb_double[(WORDS-1)/2-1:0])
  };

  // Release staged ops
  // The tracker at the release pointer and the staged head's tracker are registers, so the release
  // decision starts from flops instead of two table lookups. The rest of the staged head is read
  // from the table, since it only goes into the op skid buffer.
  wire order_rel_avail = (order_rel_reg != order_w_reg);
  wire [TRK_W-1:0] rel_trk = rel_trk_reg;
  wire rel_ready = order_rel_avail && (|(wlast_reg & rel_onehot_reg)) &&
      !(asm_valid_reg && (asm_trk_reg == rel_trk));
  wire stg_any = !stg_empty_reg;
  wire [TRK_W-1:0] stg_trk;
  wire [SLOT_W-1:0] stg_slot;
  wire [LINE_W-1:0] stg_line;
  wire [1:0] stg_half;
  wire [1:0] stg_full;
  assign stg_trk = stg_head_trk_reg;
  assign {stg_slot, stg_line, stg_half, stg_full} = stg_reg[stg_rd_reg[SLOT_W-1:0]][STG_W-TRK_W-1:0];
  wire stg_match = stg_any && (stg_trk == rel_trk);
  wire rel_err = |(err_reg & rel_onehot_reg);

  // A malformed burst returns its slots one per cycle, in cycles with no completion.
  wire op_ready;
  wire op_push = rel_ready && !rel_err && stg_match;
  wire drop = rel_ready && rel_err && stg_match && !ret_valid;
  wire rel_finish = rel_ready && !stg_match && (!rel_err || !err_valid_reg);
  wire stg_pop = drop || (op_push && op_ready);
  wire [4:0] rel_user = user_reg[rel_trk];
  wire [PART_W-1:0] rel_alloc_part = rel_user[2] ? rel_user[4:3] : rel_user[1:0];

  // Register released ops
  // The extra cycle on writes keeps the tracker lookups off the issue path into the tag pipeline.
  akg_front_skid #(
      .WIDTH(OP_W)
  ) u_op_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_enable(1'b1),
      .in_valid(op_push),
      .in_data({
        stg_line, rel_user[1:0], rel_alloc_part, rel_user[2], stg_slot, stg_half, stg_full
      }),
      .in_ready(op_ready),
      .out_valid(req_valid),
      .out_data({req_line, req_part, req_alloc_part, req_stash, req_slot, req_half, req_half_full}),
      .out_ready(grant)
  );

  // Return slots a cycle after completion or drop
  reg slot_push_reg;
  reg [SLOT_W-1:0] slot_push_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_push_reg <= 1'b0;
    end else begin
      slot_push_reg <= ret_valid || drop;
    end
  end

  always @(posedge clk) begin
    slot_push_idx_reg <= ret_valid ? ret_slot : stg_slot;
  end

  akg_front_freelist #(
      .DEPTH(SLOTS),
      .IDX_W(SLOT_W)
  ) u_slot_free (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid(slot_valid),
      .out_idx(slot_idx),
      .pop(new_op),
      .push(slot_push_reg),
      .push_idx(slot_push_idx_reg)
  );

  // Register completions before counting them
  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
    end else begin
      cmp_valid_reg <= ret_valid;
    end
  end

  always @(posedge clk) begin
    cmp_trk_reg  <= slot_trk_reg[ret_slot];
    cmp_resp_reg <= ret_resp;
  end

  // Pick a B response
  // The lowest eligible tracker above the last pick wins, else the lowest one.
  wire [ TRKS-1:0] b_eligible = active_reg & head_reg & released_reg & pend_zero_reg;
  wire [ TRKS-1:0] b_upper = b_eligible & rr_mask_reg;

  reg  [TRK_W-1:0] rr_idx;
  reg  [TRK_W-1:0] rr_wrap_idx;
  always @(*) begin
    rr_idx = {TRK_W{1'b0}};
    rr_wrap_idx = {TRK_W{1'b0}};
    for (i = TRKS - 1; i >= 0; i = i - 1) begin
      if (b_upper[i]) rr_idx = i[TRK_W-1:0];
      if (b_eligible[i]) rr_wrap_idx = i[TRK_W-1:0];
    end
  end

  wire b_load = !b_valid_reg || s_axi_bready;
  assign b_pick = b_load && (|b_eligible);
  assign b_idx  = (|b_upper) ? rr_idx : rr_wrap_idx;

  // Pass the ID head on
  // The successor takes the head one cycle after the pick.
  // A tracker linked behind the picked one in the pick cycle is found here too.
  wire [TRK_W-1:0] b_succ = succ_reg[b_free_idx_reg];
  wire b_has_succ = b_free_valid_reg && has_succ_reg[b_free_idx_reg];

  // Count line ops and completions
  // The zero flag follows from the old flag and a compare with one, which keeps the counter's
  // adder off the flag and the B pick.
  reg [TRKS-1:0] pend_clear;
  reg [TRKS-1:0] pend_inc;
  reg [TRKS-1:0] pend_dec;
  reg [TRKS-1:0] pend_one;
  reg [6:0] pend_next[0:TRKS-1];
  reg [TRKS-1:0] pend_zero_next;
  always @(*) begin
    for (i = 0; i < TRKS; i = i + 1) begin
      pend_clear[i] = (aw_pop && (trk_idx == i[TRK_W-1:0])) ||
          (rel_finish && rel_err && rel_onehot_reg[i]);
      pend_inc[i] = flush && (asm_trk_reg == i[TRK_W-1:0]);
      pend_dec[i] = cmp_valid_reg && (cmp_trk_reg == i[TRK_W-1:0]);
      pend_one[i] = (pend_reg[i] == 7'd1);
      if (pend_clear[i]) pend_next[i] = 7'd0;
      else pend_next[i] = pend_reg[i] + {6'd0, pend_inc[i]} - {6'd0, pend_dec[i]};
      if (pend_clear[i]) pend_zero_next[i] = 1'b1;
      else if (pend_inc[i] == pend_dec[i]) pend_zero_next[i] = pend_zero_reg[i];
      else pend_zero_next[i] = pend_dec[i] && pend_one[i];
    end
  end

  // Update tracker control state
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= {TRKS{1'b0}};
      head_reg <= {TRKS{1'b0}};
      tail_reg <= {TRKS{1'b0}};
      has_succ_reg <= {TRKS{1'b0}};
      err_reg <= {TRKS{1'b0}};
      wlast_reg <= {TRKS{1'b0}};
      released_reg <= {TRKS{1'b0}};
      pend_zero_reg <= {TRKS{1'b1}};
      rr_mask_reg <= {TRKS{1'b1}};
      b_free_valid_reg <= 1'b0;
      for (i = 0; i < TRKS; i = i + 1) begin
        pend_reg[i] <= 7'd0;
        resp_reg[i] <= `AKG_RESP_OKAY;
      end
    end else begin
      // Free on B
      b_free_valid_reg <= b_pick;
      if (b_pick) begin
        active_reg[b_idx] <= 1'b0;
        for (i = 0; i < TRKS; i = i + 1) rr_mask_reg[i] <= (i[TRK_W-1:0] > b_idx);
      end
      if (b_has_succ) head_reg[b_succ] <= 1'b1;

      // Allocate on AW
      if (aw_pop) begin
        for (i = 0; i < TRKS; i = i + 1) begin
          if (link_match[i]) begin
            tail_reg[i] <= 1'b0;
            has_succ_reg[i] <= 1'b1;
          end
        end
        active_reg[trk_idx] <= 1'b1;
        head_reg[trk_idx] <= !link_any;
        tail_reg[trk_idx] <= 1'b1;
        has_succ_reg[trk_idx] <= 1'b0;
        err_reg[trk_idx] <= aw_bad;
        wlast_reg[trk_idx] <= 1'b0;
        released_reg[trk_idx] <= 1'b0;
        resp_reg[trk_idx] <= `AKG_RESP_OKAY;
      end

      // Record WLAST and length mismatches
      if (w_take && (early || late)) err_reg[w_trk_reg] <= 1'b1;
      if (w_done) wlast_reg[w_trk_reg] <= 1'b1;

      // Store the counts
      for (i = 0; i < TRKS; i = i + 1) pend_reg[i] <= pend_next[i];
      pend_zero_reg <= pend_zero_next;
      if (cmp_valid_reg && (cmp_resp_reg > resp_reg[cmp_trk_reg]))
        resp_reg[cmp_trk_reg] <= cmp_resp_reg;

      // Finish release
      for (i = 0; i < TRKS; i = i + 1) begin
        if (rel_finish && rel_onehot_reg[i]) begin
          released_reg[i] <= 1'b1;
          if (rel_err) resp_reg[i] <= `AKG_RESP_SLVERR;
        end
      end
    end
  end

  // Store tracker fields
  always @(posedge clk) begin
    if (aw_pop) begin
      id_reg[trk_idx] <= aw_id;
      addr_reg[trk_idx] <= aw_addr;
      len_reg[trk_idx] <= aw_len;
      size_reg[trk_idx] <= aw_geom_size;
      burst_reg[trk_idx] <= aw_burst;
      region_reg[trk_idx] <= aw_geom_region_mask;
      user_reg[trk_idx] <= aw_user;
      order_reg[order_tail_reg[TRK_W-1:0]] <= trk_idx;
      for (i = 0; i < TRKS; i = i + 1) begin
        if (link_match[i]) succ_reg[i] <= trk_idx;
      end
    end
  end

  // Read the next release tracker ahead
  // Both candidates are looked up before the release decision, and a tracker allocated into
  // either order entry in this cycle is taken from AW.
  wire [TRK_W:0] order_rel_inc = order_rel_reg + 1'b1;
  wire rel_fill_cur = aw_pop && (order_tail_reg == order_rel_reg);
  wire rel_fill_inc = aw_pop && (order_tail_reg == order_rel_inc);
  wire [TRK_W-1:0] rel_trk_cur = rel_fill_cur ? trk_idx : rel_trk_reg;
  wire [TRK_W-1:0] rel_trk_inc = rel_fill_inc ? trk_idx : order_reg[order_rel_inc[TRK_W-1:0]];
  reg [TRKS-1:0] rel_cur_onehot;
  reg [TRKS-1:0] rel_inc_onehot;
  always @(*) begin
    for (i = 0; i < TRKS; i = i + 1) begin
      rel_cur_onehot[i] = (rel_trk_cur == i[TRK_W-1:0]);
      rel_inc_onehot[i] = (rel_trk_inc == i[TRK_W-1:0]);
    end
  end

  // Look up the tracker behind the W pointer
  // An entry that is written in the same cycle is taken from the AW being accepted.
  wire [TRK_W:0] order_w_inc = order_w_reg + 1'b1;
  wire [TRK_W:0] order_w_next = w_load ? order_w_inc : order_w_reg;
  wire [TRK_W-1:0] order_w_trk_load = (aw_pop && (order_w_inc == order_tail_reg)) ? trk_idx :
      order_reg[order_w_inc[TRK_W-1:0]];
  wire [TRK_W-1:0] order_w_trk_hold = (aw_pop && (order_w_reg == order_tail_reg)) ? trk_idx :
      order_w_trk_reg;
  wire [TRK_W-1:0] order_w_trk_next = w_load ? order_w_trk_load : order_w_trk_hold;

  // Advance order pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      order_tail_reg <= {(TRK_W + 1) {1'b0}};
      order_w_reg <= {(TRK_W + 1) {1'b0}};
      order_w_trk_reg <= {TRK_W{1'b0}};
      order_rel_reg <= {(TRK_W + 1) {1'b0}};
      rel_trk_reg <= {TRK_W{1'b0}};
      rel_onehot_reg <= {TRKS{1'b0}};
    end else begin
      if (aw_pop) order_tail_reg <= order_tail_reg + 1'b1;
      order_w_reg <= order_w_next;
      order_w_trk_reg <= order_w_trk_next;
      if (rel_finish) order_rel_reg <= order_rel_inc;
      rel_trk_reg <= rel_finish ? rel_trk_inc : rel_trk_cur;
      rel_onehot_reg <= rel_finish ? rel_inc_onehot : rel_cur_onehot;
    end
  end

  // Track the W burst
  always @(posedge clk) begin
    if (!rst_n) begin
      w_busy_reg <= 1'b0;
    end else begin
      if (w_load) w_busy_reg <= 1'b1;
      else if (w_done) w_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_trk_reg <= load_trk;
      w_addr_reg <= addr_reg[load_trk];
      w_beat_reg <= 8'd0;
      w_len_reg <= len_reg[load_trk];
      w_size_reg <= size_reg[load_trk];
      w_burst_reg <= burst_reg[load_trk];
      w_region_reg <= region_reg[load_trk];
      w_discard_reg <= err_reg[load_trk];
      w_over_reg <= 1'b0;
      w_newop_reg <= 1'b1;
    end else if (w_take) begin
      w_addr_reg[11:0] <= next_addr12;
      if (!w_over_reg) w_beat_reg <= w_beat_reg + 8'd1;
      if (late) w_over_reg <= 1'b1;
      w_newop_reg <= next_newop;
    end
  end

  // Assemble lines
  always @(posedge clk) begin
    if (!rst_n) begin
      asm_valid_reg <= 1'b0;
      asm_complete_reg <= 1'b0;
    end else begin
      if (asm_beat) begin
        asm_valid_reg <= 1'b1;
        asm_complete_reg <= beat_end || w_last;
      end else if (flush) begin
        asm_valid_reg <= 1'b0;
        asm_complete_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (asm_beat) begin
      asm_data_reg <= merged_data;
      asm_strb_reg <= merged_strb;
    end
    if (new_op) begin
      asm_trk_reg  <= w_trk_reg;
      asm_slot_reg <= slot_idx;
      asm_line_reg <= w_addr_reg[ADDR_W-1:6];
    end
  end

  // Keep copies of the assembly tracker for the table writes
  // The staged table and the slot table each take their own copy, so that the release and count
  // compares on the original do not sit behind the buffering of 128 table entries. The copies are
  // marked keep, because synthesis otherwise joins registers that are equal from reset on.
  always @(posedge clk) begin
    if (new_op) begin
      asm_trk_stage_reg <= w_trk_reg;
      asm_trk_slot_reg  <= w_trk_reg;
    end
  end

  // Stage flushed ops
  // The head's tracker is a register loaded from the entry behind it. While the head would be empty
  // it loads the assembly tracker in every cycle, flushed or not, so the late flush stays off its
  // select. The empty and one-entry flags are registers, because comparing the pointers there would
  // fan out behind an incrementer.
  wire [STG_W-1:0] stg_entry = {
    asm_trk_stage_reg, asm_slot_reg, asm_line_reg, flush_half, flush_full
  };
  wire [SLOT_W:0] stg_rd_inc = stg_rd_reg + 1'b1;
  wire [TRK_W-1:0] stg_trk_cur = stg_empty_reg ? asm_trk_reg : stg_head_trk_reg;
  wire [TRK_W-1:0] stg_trk_inc = stg_one_reg ? asm_trk_reg :
      stg_reg[stg_rd_inc[SLOT_W-1:0]][STG_W-1:STG_W-TRK_W];

  // Count the staged entries
  wire [SLOT_W:0] stg_count = stg_wr_reg - stg_rd_reg;
  wire stg_two = (stg_count == 2);
  wire stg_empty_next = !flush && (stg_pop ? stg_one_reg : stg_empty_reg);
  wire stg_one_next = flush ? (stg_pop ? stg_one_reg : stg_empty_reg) :
      (stg_pop ? stg_two : stg_one_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      stg_rd_reg <= {(SLOT_W + 1) {1'b0}};
      stg_wr_reg <= {(SLOT_W + 1) {1'b0}};
      stg_empty_reg <= 1'b1;
      stg_one_reg <= 1'b0;
    end else begin
      if (flush) stg_wr_reg <= stg_wr_reg + 1'b1;
      if (stg_pop) stg_rd_reg <= stg_rd_inc;
      stg_empty_reg <= stg_empty_next;
      stg_one_reg <= stg_one_next;
    end
  end

  always @(posedge clk) begin
    stg_head_trk_reg <= stg_pop ? stg_trk_inc : stg_trk_cur;
    if (flush) begin
      stg_reg[stg_wr_reg[SLOT_W-1:0]] <= stg_entry;
      slot_trk_reg[asm_slot_reg] <= asm_trk_slot_reg;
    end
  end

  // Drive B
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      if (b_pick) b_valid_reg <= 1'b1;
      else if (s_axi_bready) b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    b_free_idx_reg <= b_idx;
    if (b_pick) begin
      b_id_reg   <= id_reg[b_idx];
      b_resp_reg <= resp_reg[b_idx];
    end
  end

  assign s_axi_bid = b_id_reg;
  assign s_axi_bresp = b_resp_reg;
  assign s_axi_bvalid = b_valid_reg;

  // Hold the error event
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      if (rel_finish && rel_err) err_valid_reg <= 1'b1;
      else if (err_ready) err_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rel_finish && rel_err) err_addr_reg <= addr_reg[rel_trk];
  end

  assign err_valid = err_valid_reg;
  assign err_addr  = err_addr_reg;

  // Report buffer errors
  // A read with an uncorrectable word reports that class only.
  reg wdb_err_valid_reg;
  reg [`AKG_ERR_W-1:0] wdb_err_code_reg;
  reg [SLOT_W-1:0] wdb_err_row_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdb_err_valid_reg <= 1'b0;
    end else begin
      wdb_err_valid_reg <= wdb_read2_reg && (wdb_ue || wdb_ce);
    end
  end

  always @(posedge clk) begin
    wdb_err_code_reg <= wdb_ue ? `AKG_ERR_WDB_UE : `AKG_ERR_BUF_CE;
    wdb_err_row_reg  <= wdb_slot2_reg;
  end

  assign wdb_err_valid = wdb_err_valid_reg;
  assign wdb_err_code  = wdb_err_code_reg;
  assign wdb_err_addr  = {{(ADDR_W - 12) {1'b0}}, RAM_ID, {(8 - SLOT_W) {1'b0}}, wdb_err_row_reg};

endmodule
