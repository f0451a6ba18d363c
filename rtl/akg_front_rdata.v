// Read data buffer and R channel
`include "akg_defs.vh"

module akg_front_rdata (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire                      slot_valid,
    output wire [   `AKG_SLOT_W-1:0] slot_idx,
    input  wire                      slot_pop,
    input  wire                      sd_wr_valid,
    input  wire [   `AKG_SLOT_W-1:0] sd_wr_slot,
    input  wire [    `AKG_SID_W-1:0] sd_wr_id,
    input  wire [               5:0] sd_wr_off,
    input  wire [               2:0] sd_wr_size,
    input  wire [               5:0] sd_wr_mask,
    input  wire [               7:0] sd_wr_beats,
    input  wire                      sd_wr_last,
    input  wire                      sd_fix_valid,
    input  wire [   `AKG_SLOT_W-1:0] sd_fix_slot,
    input  wire [               7:0] sd_fix_beats,
    input  wire                      killed_valid,
    input  wire [   `AKG_SLOT_W-1:0] killed_slot,
    input  wire                      ret_valid,
    input  wire [   `AKG_SLOT_W-1:0] ret_slot,
    input  wire [               3:0] ret_resp,
    input  wire [`AKG_LINE_BITS-1:0] ret_data,
    output wire [    `AKG_SID_W-1:0] s_axi_rid,
    output wire [   `AKG_BEAT_W-1:0] s_axi_rdata,
    output wire [               1:0] s_axi_rresp,
    output wire                      s_axi_rlast,
    output wire                      s_axi_rvalid,
    input  wire                      s_axi_rready,
    output wire                      burst_done,
    output wire                      err_valid,
    output wire [    `AKG_ERR_W-1:0] err_code,
    output wire [   `AKG_ADDR_W-1:0] err_addr
);

  localparam SLOTS = `AKG_SLOTS;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam MEMBER_W = 3;
  localparam GROUP_W = SLOT_W - MEMBER_W;
  localparam SID_W = `AKG_SID_W;
  localparam BEAT_W = `AKG_BEAT_W;
  localparam LINE_BITS = `AKG_LINE_BITS;
  localparam WORDS = LINE_BITS / 64;
  localparam ROW_W = WORDS * 72;
  localparam [3:0] RAM_ID = 4'd1;
  localparam LQ_DEPTH = 4;
  localparam LQ_W = 2;
  localparam LINK_COPIES = 4;
  localparam LINK_SPAN = SLOTS / LINK_COPIES;
  // Descriptor: id, offset, size, step mask, beats - 1, last, error, response
  localparam DESC_W = SID_W + 6 + 3 + 6 + 8 + 1 + 1 + 4;
  localparam P_RESP = 0;
  localparam P_ERR = 4;
  localparam P_LAST = 5;
  localparam P_BEATS = 6;
  localparam P_MASK = 14;
  localparam P_SIZE = 20;
  localparam P_OFF = 23;
  localparam P_ID = 29;

  // Slot state
  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] head_reg;
  reg [SLOTS-1:0] tail_reg;
  reg [SLOTS-1:0] has_succ_reg;
  reg [SLOT_W-1:0] succ_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] pred_reg[0:SLOTS-1];
  reg [SID_W-1:0] id_reg[0:SLOTS-1];
  reg [5:0] off_reg[0:SLOTS-1];
  reg [5:0] next_off_reg[0:SLOTS-1];
  reg [2:0] size_reg[0:SLOTS-1];
  reg [5:0] mask_reg[0:SLOTS-1];
  reg [7:0] beats_reg[0:SLOTS-1];
  reg [7:0] next_beats_reg[0:SLOTS-1];
  reg [SLOTS-1:0] single_reg;
  reg [SLOTS-1:0] last_reg;
  reg [SLOTS-1:0] err_reg;
  reg [3:0] resp_reg[0:SLOTS-1];
  reg [SLOTS-1:0] eligible_reg;
  reg [SLOTS-1:0] rr_mask_reg;
  reg [SLOTS-1:0] picked_reg;
  reg free_push_reg;

  // Descriptor write
  reg sd_valid_reg;
  reg [SLOT_W-1:0] sd_slot_reg;
  reg [SID_W-1:0] sd_id_reg;
  (* keep *) reg [SID_W-1:0] sd_link_id_reg[0:LINK_COPIES-1];
  reg [5:0] sd_off_reg;
  reg [2:0] sd_size_reg;
  reg [5:0] sd_mask_reg;
  reg [7:0] sd_beats_reg;
  reg sd_last_reg;

  // Read pipeline and line queue
  reg ram1_valid_reg;
  (* keep *) reg ram1_load_reg;
  reg ram2_valid_reg;
  reg ram2_desc_valid_reg;
  reg ram2_data_valid_reg;
  reg [SLOT_W-1:0] ram1_idx_reg;
  reg [SLOT_W-1:0] ram2_idx_reg;
  reg [DESC_W-1:0] ram2_desc_reg;
  reg ram2_single_reg;
  reg [LINE_BITS-1:0] lq_data_reg[0:LQ_DEPTH-1];
  reg [DESC_W-1:0] lq_desc_reg[0:LQ_DEPTH-1];
  reg [LQ_W-1:0] lq_rd_reg;
  reg [LQ_W-1:0] lq_wr_reg;
  reg [LQ_W:0] lq_count_reg;
  reg lq_empty_reg;

  // R output register
  reg r_valid_reg;
  reg [SID_W-1:0] r_id_reg;
  reg [BEAT_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;
  reg r_last_reg;

  integer i;

  // Advance an offset by one beat
  function [5:0] step_off;
    input [5:0] off;
    input [2:0] size;
    input [5:0] mask;
    reg [5:0] size_bytes;
    reg [5:0] aligned_off;
    begin
      size_bytes = 6'd1 << size;
      aligned_off = off & ~(size_bytes - 6'd1);
      step_off = (off & ~mask) | ((aligned_off + size_bytes) & mask);
    end
  endfunction

  // Advance a descriptor by one beat
  function [DESC_W-1:0] step_desc;
    input [DESC_W-1:0] desc;
    input [5:0] next_off;
    begin
      step_desc = desc;
      step_desc[P_OFF+:6] = next_off;
      step_desc[P_BEATS+:8] = desc[P_BEATS+:8] - 8'd1;
    end
  endfunction

  // Find the lowest set bit by a tree of pairs
  // A node takes the index of its upper half only when its lower half is empty and the upper
  // one is not, so an empty vector gives index 0. The any bits of a level settle before the
  // indexes reach it, which leaves one select per level on the index path. The result is
  // {any, index}.
  function [SLOT_W:0] lowest_slot;
    input [SLOTS-1:0] vector;
    reg [SLOTS-1:0] any;
    reg [SLOTS*SLOT_W-1:0] index;
    reg [SLOT_W-1:0] half_bit;
    integer level;
    integer k;
    begin
      any = vector;
      index = {(SLOTS * SLOT_W) {1'b0}};
      for (level = 0; level < SLOT_W; level = level + 1) begin
        half_bit = {{(SLOT_W - 1) {1'b0}}, 1'b1} << level;
        for (k = 0; k < (SLOTS >> (level + 1)); k = k + 1) begin
          index[k*SLOT_W+:SLOT_W] = (!any[2*k] && any[2*k+1])
              ? (index[(2*k+1)*SLOT_W+:SLOT_W] | half_bit) : index[2*k*SLOT_W+:SLOT_W];
          any[k] = any[2*k] | any[2*k+1];
        end
      end
      lowest_slot = {any[0], index[SLOT_W-1:0]};
    end
  endfunction

  // Set every slot bit above an index
  // The index is split into a group of eight and a member within it, so every bit is one AND-OR
  // past two small decoders.
  function [SLOTS-1:0] slots_above;
    input [SLOT_W-1:0] index;
    reg [(1<<GROUP_W)-1:0] group_above;
    reg [(1<<GROUP_W)-1:0] group_at;
    reg [(1<<MEMBER_W)-1:0] member_above;
    integer k;
    begin
      for (k = 0; k < (1 << GROUP_W); k = k + 1) begin
        group_above[k] = (k[GROUP_W-1:0] > index[SLOT_W-1:MEMBER_W]);
        group_at[k] = (k[GROUP_W-1:0] == index[SLOT_W-1:MEMBER_W]);
      end
      for (k = 0; k < (1 << MEMBER_W); k = k + 1) begin
        member_above[k] = (k[MEMBER_W-1:0] > index[MEMBER_W-1:0]);
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        slots_above[k] = group_above[k>>MEMBER_W]
            || (group_at[k>>MEMBER_W] && member_above[k[MEMBER_W-1:0]]);
      end
    end
  endfunction

  // Encode a one-hot slot vector
  function [SLOT_W-1:0] slot_index;
    input [SLOTS-1:0] onehot;
    integer k;
    begin
      slot_index = {SLOT_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (onehot[k]) slot_index = slot_index | k[SLOT_W-1:0];
      end
    end
  endfunction

  // Decode a slot index
  function [SLOTS-1:0] slot_onehot;
    input [SLOT_W-1:0] index;
    begin
      slot_onehot = {{(SLOTS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Select one slot bit by a tree of two-way choices
  function slot_bit;
    input [SLOTS-1:0] vector;
    input [SLOT_W-1:0] index;
    reg [SLOTS-1:0] choice;
    integer level;
    integer k;
    begin
      choice = vector;
      for (level = 0; level < SLOT_W; level = level + 1) begin
        for (k = 0; k < (SLOTS >> (level + 1)); k = k + 1) begin
          choice[k] = index[level] ? choice[2*k+1] : choice[2*k];
        end
      end
      slot_bit = choice[0];
    end
  endfunction

  // Take the half-line that holds the beat
  function [BEAT_W-1:0] beat_data;
    input [DESC_W-1:0] desc;
    input [LINE_BITS-1:0] line;
    reg error;
    reg upper_half;
    begin
      error = desc[P_ERR];
      upper_half = desc[P_OFF+5];
      beat_data = error ? {BEAT_W{1'b0}} : (upper_half ? line[LINE_BITS-1:BEAT_W] : line[BEAT_W-1:0]);
    end
  endfunction

  // Allocate slots
  // A picked slot returns to the free list from the registered pick.
  wire [SLOT_W-1:0] free_idx;

  akg_front_freelist #(
      .DEPTH(SLOTS),
      .IDX_W(SLOT_W)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .out_valid(slot_valid),
      .out_idx(slot_idx),
      .pop(slot_pop),
      .push(free_push_reg),
      .push_idx(free_idx)
  );


  // Pick a drainable slot
  // A slot drains once its line is back and every older slot of its ID has been picked. The
  // eligible set is kept in its own register, equal to valid, head and ready together, so that
  // the pick starts from flops.
  wire [SLOTS-1:0] eligible = eligible_reg;
  wire [SLOTS-1:0] upper = eligible & rr_mask_reg;
  wire [LQ_W+1:0] in_flight = {1'b0, lq_count_reg} + {{LQ_W{1'b0}}, ram1_valid_reg}
      + {{LQ_W{1'b0}}, ram2_valid_reg};
  wire credit = (in_flight < LQ_DEPTH);

  // Pick round robin among eligible slots
  // The masked and the full set are searched by index trees, and the masked set's any bit
  // selects last. The one-hot pick and the next mask are decoded from that index. A prefix
  // over the slots would be shorter on paper, but synthesis maps it as a ripple chain.
  wire [SLOT_W:0] upper_lowest = lowest_slot(upper);
  wire [SLOT_W:0] eligible_lowest = lowest_slot(eligible);
  wire upper_any = upper_lowest[SLOT_W];
  wire eligible_any = eligible_lowest[SLOT_W];

  // Read the picked slot
  // An eligible slot is never being written.
  wire ram_read = credit && eligible_any;
  wire [SLOT_W-1:0] ram_idx = upper_any ? upper_lowest[SLOT_W-1:0] : eligible_lowest[SLOT_W-1:0];
  wire [SLOTS-1:0] ram_onehot = slot_onehot(ram_idx) & {SLOTS{ram_read}};
  wire [SLOTS-1:0] rr_mask_next = slots_above(ram_idx);

  // Bypass a returning head line
  // A line already at the head of its ID skips the buffer only with no buffer read in flight,
  // because those are older in R order, and only in a cycle without a buffer read. Giving the
  // read precedence keeps the return slot off the pick and leaves each slot's update with its
  // own decode of the return slot, with no OR over all slots behind it. The line that is not
  // bypassed is read from the buffer later.
  // A returning slot is always valid, so its head flag alone decides, and it is selected by a
  // tree on the return slot. With no buffer read in flight the credit is the queue's alone, so
  // its adder is left out.
  wire bypass_open = ret_valid && !lq_count_reg[LQ_W] && !ram1_valid_reg && !ram2_valid_reg
      && !ram_read;
  wire [SLOTS-1:0] ret_onehot = slot_onehot(ret_slot) & {SLOTS{ret_valid}};
  wire [SLOTS-1:0] bypass_onehot = ret_onehot & head_reg & {SLOTS{bypass_open}};
  wire ret_head = slot_bit(head_reg, ret_slot);
  wire ret_head_multi = slot_bit(head_reg & ~single_reg, ret_slot);
  wire bypass = bypass_open && ret_head;
  wire pick = bypass || ram_read;
  wire [SLOTS-1:0] pick_onehot = bypass_onehot | ram_onehot;

  // Register descriptor writes
  // A slot's descriptor is written one cycle after its grant, which keeps the burst splitter's
  // arithmetic apart from the fan-out into the slot tables. Its line cannot come back or be
  // killed that early. A fix of a malformed burst's first op lands in the same cycle and wins.
  always @(posedge clk) begin
    if (!rst_n) begin
      sd_valid_reg <= 1'b0;
    end else begin
      sd_valid_reg <= sd_wr_valid;
    end
  end

  always @(posedge clk) begin
    sd_slot_reg  <= sd_wr_slot;
    sd_id_reg    <= sd_wr_id;
    sd_off_reg   <= sd_wr_off;
    sd_size_reg  <= sd_wr_size;
    sd_mask_reg  <= sd_wr_mask;
    sd_beats_reg <= sd_wr_beats;
    sd_last_reg  <= sd_wr_last;
  end

  // Keep copies of the ID for the link compare
  // Each copy serves a quarter of the slots, so the compare against every tail does not wait on
  // one register driving all of them beside the ID table's write. The copies are marked keep,
  // because synthesis otherwise joins registers that are equal from reset on.
  always @(posedge clk) begin
    for (i = 0; i < LINK_COPIES; i = i + 1) sd_link_id_reg[i] <= sd_wr_id;
  end

  // Link new slots per ID
  reg [SLOTS-1:0] link_match;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      link_match[i] = valid_reg[i] && tail_reg[i] && (id_reg[i] == sd_link_id_reg[i/LINK_SPAN]);
    end
  end
  wire link_any = |link_match;

  // Promote the successor of a buffer pick
  // Every waiting slot keeps the index of the slot ahead of it, so the successor of the slot that
  // the buffer reads now is found by comparing with the RAM address, and it can drain in the next
  // cycle. The compare sits beside the pick's own decoder rather than behind a successor lookup.
  reg [SLOTS-1:0] follow_match;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      follow_match[i] = valid_reg[i] && !head_reg[i] && (pred_reg[i] == ram_idx);
    end
  end
  wire [ SLOTS-1:0] follow = follow_match & {SLOTS{ram_read}};

  // Advance the ID head from the registered pick
  // This catches the successor of a bypass and a successor linked in its predecessor's pick
  // cycle, which both drain two cycles after their predecessor. For every other buffer pick it
  // finds a head already promoted.
  reg  [SLOT_W-1:0] picked_succ;
  always @(*) begin
    picked_succ = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (picked_reg[i]) picked_succ = picked_succ | succ_reg[i];
    end
  end
  wire picked_has_succ = |(picked_reg & has_succ_reg);
  wire [SLOTS-1:0] next_head = slot_onehot(picked_succ) & {SLOTS{picked_has_succ}};
  assign free_idx = slot_index(picked_reg);

  // Precompute the eligible set
  // A slot written this cycle is not ready, so the written slot is simply cleared.
  wire [SLOTS-1:0] sd_onehot = slot_onehot(sd_slot_reg) & {SLOTS{sd_valid_reg}};
  wire [SLOTS-1:0] killed_onehot = slot_onehot(killed_slot) & {SLOTS{killed_valid}};
  wire [SLOTS-1:0] eligible_next = valid_reg & ~pick_onehot & ~sd_onehot
      & (head_reg | next_head | follow) & (ready_reg | ret_onehot | killed_onehot);

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
      ready_reg <= {SLOTS{1'b0}};
      head_reg <= {SLOTS{1'b0}};
      tail_reg <= {SLOTS{1'b0}};
      has_succ_reg <= {SLOTS{1'b0}};
      eligible_reg <= {SLOTS{1'b0}};
      rr_mask_reg <= {SLOTS{1'b1}};
      picked_reg <= {SLOTS{1'b0}};
      free_push_reg <= 1'b0;
    end else begin
      eligible_reg <= eligible_next;
      picked_reg <= pick_onehot;
      head_reg <= head_reg | next_head | follow;
      free_push_reg <= pick;
      valid_reg <= valid_reg & ~pick_onehot;
      if (ram_read) rr_mask_reg <= rr_mask_next;
      if (ret_valid) ready_reg[ret_slot] <= 1'b1;
      if (killed_valid) ready_reg[killed_slot] <= 1'b1;
      if (sd_valid_reg) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (link_match[i]) begin
            tail_reg[i] <= 1'b0;
            has_succ_reg[i] <= 1'b1;
          end
        end
        valid_reg[sd_slot_reg] <= 1'b1;
        ready_reg[sd_slot_reg] <= 1'b0;
        head_reg[sd_slot_reg] <= !link_any;
        tail_reg[sd_slot_reg] <= 1'b1;
        has_succ_reg[sd_slot_reg] <= 1'b0;
      end
    end
  end

  // Fold a burst fix into the count fields
  // The fix of a malformed burst's first op is registered from the same grant as that op's
  // descriptor, so it always comes with the descriptor write to the same slot. The fixed count is
  // chosen once ahead of the slot decode, which leaves each count table a single write and keeps
  // the fix's count off the 64 slot enables.
  wire [7:0] store_beats = sd_fix_valid ? sd_fix_beats : sd_beats_reg;
  wire [7:0] store_next_beats = sd_fix_valid ? (sd_fix_beats - 8'd1) : (sd_beats_reg - 8'd1);
  wire store_single = sd_fix_valid ? (sd_fix_beats == 8'd0) : (sd_beats_reg == 8'd0);

  // Store descriptors
  // The second offset and the count after the first beat are stored too, so that a returning
  // line is stepped without an adder behind the slot lookup.
  always @(posedge clk) begin
    if (sd_valid_reg) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (link_match[i]) succ_reg[i] <= sd_slot_reg;
      end
      pred_reg[sd_slot_reg] <= slot_index(link_match);
      id_reg[sd_slot_reg] <= sd_id_reg;
      off_reg[sd_slot_reg] <= sd_off_reg;
      next_off_reg[sd_slot_reg] <= step_off(sd_off_reg, sd_size_reg, sd_mask_reg);
      size_reg[sd_slot_reg] <= sd_size_reg;
      mask_reg[sd_slot_reg] <= sd_mask_reg;
      beats_reg[sd_slot_reg] <= store_beats;
      next_beats_reg[sd_slot_reg] <= store_next_beats;
      single_reg[sd_slot_reg] <= store_single;
      last_reg[sd_slot_reg] <= sd_last_reg;
      err_reg[sd_slot_reg] <= 1'b0;
    end
    if (sd_fix_valid) begin
      last_reg[sd_fix_slot] <= 1'b1;
      err_reg[sd_fix_slot] <= 1'b1;
    end
    if (ret_valid) resp_reg[ret_slot] <= ret_resp;
  end

  // Look up descriptors
  // A buffer read looks up its descriptor one cycle after the pick. The slot is not reallocated
  // before then, because its free-list push is registered.
  wire [DESC_W-1:0] ram1_desc = {
    id_reg[ram1_idx_reg],
    off_reg[ram1_idx_reg],
    size_reg[ram1_idx_reg],
    mask_reg[ram1_idx_reg],
    beats_reg[ram1_idx_reg],
    last_reg[ram1_idx_reg],
    err_reg[ram1_idx_reg],
    resp_reg[ram1_idx_reg]
  };
  wire [DESC_W-1:0] bypass_desc = {
    id_reg[ret_slot],
    off_reg[ret_slot],
    size_reg[ret_slot],
    mask_reg[ret_slot],
    beats_reg[ret_slot],
    last_reg[ret_slot],
    err_reg[ret_slot],
    ret_resp
  };

  // Encode returning lines
  wire [ROW_W-1:0] ret_row;

  akg_data_row_enc #(
      .WORDS(WORDS)
  ) u_enc (
      .data(ret_data),
      .row (ret_row)
  );

  // Read the buffer
  // The check sits in the RAM's second cycle, in place of its output register.
  wire [ROW_W-1:0] ram_row;
  wire [LINE_BITS-1:0] ram_rd_data;
  wire [WORDS-1:0] ram_single;
  wire [WORDS-1:0] ram_double;

  akg_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ROW_W),
      .READ_REG(0)
  ) u_rdb (
      .clk(clk),
      .rd_en(ram_read),
      .rd_addr(ram_idx),
      .rd_data(ram_row),
      .wr_en(ret_valid),
      .wr_addr(ret_slot),
      .wr_data(ret_row)
  );

  akg_buf_dec #(
      .WORDS(WORDS)
  ) u_dec (
      .clk(clk),
      .load(ram1_load_reg),
      .row(ram_row),
      .data(ram_rd_data),
      .single_error(ram_single),
      .double_error(ram_double)
  );

  // Keep copies of the read flags for the wide selects
  // The check register's load enable spans the whole corrected row, so it takes its own copy of
  // the first-cycle flag, marked keep so that synthesis does not join it back, and the control
  // logic keeps the original. In the second cycle the descriptor and the line each take their
  // own copy, so that neither select sits behind the buffering of the other or of the control
  // logic.
  always @(posedge clk) begin
    if (!rst_n) begin
      ram1_valid_reg <= 1'b0;
      ram1_load_reg <= 1'b0;
      ram2_valid_reg <= 1'b0;
      ram2_desc_valid_reg <= 1'b0;
      ram2_data_valid_reg <= 1'b0;
    end else begin
      ram1_valid_reg <= ram_read;
      ram1_load_reg <= ram_read;
      ram2_valid_reg <= ram1_valid_reg;
      ram2_desc_valid_reg <= ram1_valid_reg;
      ram2_data_valid_reg <= ram1_valid_reg;
    end
  end

  always @(posedge clk) begin
    ram1_idx_reg <= ram_idx;
    ram2_idx_reg <= ram1_idx_reg;
    ram2_desc_reg <= ram1_desc;
    ram2_single_reg <= single_reg[ram1_idx_reg];
  end

  // Fail halves with bad words
  // Only halves that hold returned data are checked, since a killed slot or an error answer
  // leaves the row unwritten or undefined.
  wire [1:0] ram2_checked;
  wire [1:0] ram2_bad;
  wire [WORDS-1:0] ram2_word_checked = {
    {(WORDS / 2) {ram2_checked[1]}}, {(WORDS / 2) {ram2_checked[0]}}
  };
  wire [3:0] ram2_resp = ram2_desc_reg[P_RESP+:4];
  wire [3:0] ram2_fixed_resp = {
    ram2_bad[1] ? `AKG_RESP_SLVERR : ram2_resp[3:2], ram2_bad[0] ? `AKG_RESP_SLVERR : ram2_resp[1:0]
  };
  wire [DESC_W-1:0] ram2_desc = {ram2_desc_reg[DESC_W-1:P_RESP+4], ram2_fixed_resp};

  assign ram2_checked[0] = !ram2_desc_reg[P_ERR] && ram2_resp[1:0] == `AKG_RESP_OKAY;
  assign ram2_checked[1] = !ram2_desc_reg[P_ERR] && ram2_resp[3:2] == `AKG_RESP_OKAY;
  assign ram2_bad[0] = ram2_checked[0] && (|ram_double[WORDS/2-1:0]);
  assign ram2_bad[1] = ram2_checked[1] && (|ram_double[WORDS-1:WORDS/2]);

  // Select the beat source
  // Every candidate is stepped and sliced on its own. The selects use registers only, because a
  // returning line can be the beat's source only when no other line is queued or read, and
  // without a bypass the beat is not emitted.
  wire in_valid = ram2_valid_reg || bypass;
  wire [DESC_W-1:0] in_desc = ram2_desc_valid_reg ? ram2_desc : bypass_desc;
  wire [LINE_BITS-1:0] in_data = ram2_data_valid_reg ? ram_rd_data : ret_data;

  // Write the line queue early
  // A returning line is written ahead of the bypass decision. The entry at the write pointer is
  // free whenever a line can arrive, because reads and bypasses take a credit, so a line that
  // is not pushed leaves no trace.
  wire in_data_write = ram2_valid_reg || (ret_valid && credit && !ram1_valid_reg);

  wire lq_empty = lq_empty_reg;
  wire src_valid = !lq_empty || in_valid;
  wire src_bypass = lq_empty && !ram2_data_valid_reg;
  wire [DESC_W-1:0] queue_desc = lq_desc_reg[lq_rd_reg];
  wire [DESC_W-1:0] held_desc = lq_empty ? ram2_desc : queue_desc;
  wire [LINE_BITS-1:0] held_data = lq_empty ? ram_rd_data : lq_data_reg[lq_rd_reg];

  // Step the candidate lines
  // The queue head and the arriving line are stepped apart, so that the queue writes choose
  // between them by the registered empty flag alone. A returning line is stepped from its stored
  // offset and count.
  wire [DESC_W-1:0] queue_stepped = step_desc(
      queue_desc, step_off(queue_desc[P_OFF+:6], queue_desc[P_SIZE+:3], queue_desc[P_MASK+:6])
  );
  wire [DESC_W-1:0] ram2_stepped = step_desc(
      ram2_desc, step_off(ram2_desc[P_OFF+:6], ram2_desc[P_SIZE+:3], ram2_desc[P_MASK+:6])
  );
  wire [DESC_W-1:0] bypass_stepped = {
    id_reg[ret_slot],
    next_off_reg[ret_slot],
    size_reg[ret_slot],
    mask_reg[ret_slot],
    next_beats_reg[ret_slot],
    last_reg[ret_slot],
    err_reg[ret_slot],
    ret_resp
  };
  wire [DESC_W-1:0] in_stepped = ram2_desc_valid_reg ? ram2_stepped : bypass_stepped;
  wire [DESC_W-1:0] src_desc = lq_empty ? in_desc : queue_desc;

  wire [SID_W-1:0] src_id = src_desc[P_ID+:SID_W];
  wire src_upper = src_desc[P_OFF+5];
  wire [7:0] src_beats = src_desc[P_BEATS+:8];
  wire src_last = src_desc[P_LAST];
  wire src_err = src_desc[P_ERR];
  wire [3:0] src_resp = src_desc[P_RESP+:4];
  wire src_done = (src_beats == 8'd0);

  // Slice the beat
  // Error beats carry zero data.
  wire [BEAT_W-1:0] held_beat = beat_data(held_desc, held_data);
  wire [BEAT_W-1:0] bypass_beat = beat_data(bypass_desc, ret_data);
  wire [BEAT_W-1:0] src_beat = src_bypass ? bypass_beat : held_beat;
  wire [1:0] src_beat_resp = src_err ? `AKG_RESP_SLVERR : (src_upper ? src_resp[3:2] : src_resp[1:0]);

  // Emit a beat
  wire out_load = !r_valid_reg || s_axi_rready;
  // A queued line is the source whenever the queue holds one, so the queue's own updates look
  // at the queue head alone and leave the return slot out.
  wire queue_done = (queue_desc[P_BEATS+:8] == 8'd0);
  wire emit = out_load && src_valid;
  wire lq_pop = out_load && !lq_empty && queue_done;
  wire lq_step = out_load && !lq_empty && !queue_done;
  wire [DESC_W-1:0] push_desc = (lq_empty && out_load) ? in_stepped : in_desc;

  // Decide the push per source
  // An arriving line is queued unless it is the whole beat source and leaves with its only beat.
  // The buffer read and the bypass are decided apart from their stored one-beat flags, so the
  // return slot reaches the push through its two tree selects alone.
  wire lq_keep = !lq_empty || !out_load;
  wire ram2_push = ram2_valid_reg && (lq_keep || !ram2_single_reg);
  wire bypass_push = bypass_open && (lq_keep ? ret_head : ret_head_multi);
  wire lq_push = ram2_push || bypass_push;

  // Count the queue
  // Both outcomes of the push are formed first and the push chooses last, because it is the
  // latest term.
  wire [LQ_W:0] lq_count_up = lq_pop ? lq_count_reg : (lq_count_reg + 1'b1);
  wire [LQ_W:0] lq_count_down = lq_pop ? (lq_count_reg - 1'b1) : lq_count_reg;
  wire [LQ_W:0] lq_count_next = lq_push ? lq_count_up : lq_count_down;
  wire lq_empty_next = !lq_push && (lq_pop ? (lq_count_reg == {{LQ_W{1'b0}}, 1'b1}) : lq_empty);

  // Move the queue pointers
  // The empty flag is kept in a register beside the count, because it selects every queue write.
  always @(posedge clk) begin
    if (!rst_n) begin
      lq_rd_reg <= {LQ_W{1'b0}};
      lq_wr_reg <= {LQ_W{1'b0}};
      lq_count_reg <= {(LQ_W + 1) {1'b0}};
      lq_empty_reg <= 1'b1;
    end else begin
      if (lq_pop) lq_rd_reg <= lq_rd_reg + 1'b1;
      if (lq_push) lq_wr_reg <= lq_wr_reg + 1'b1;
      lq_count_reg <= lq_count_next;
      lq_empty_reg <= lq_empty_next;
    end
  end

  always @(posedge clk) begin
    if (lq_step) lq_desc_reg[lq_rd_reg] <= queue_stepped;
    if (in_data_write) lq_desc_reg[lq_wr_reg] <= push_desc;
    if (in_data_write) lq_data_reg[lq_wr_reg] <= in_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      if (emit) r_valid_reg <= 1'b1;
      else if (s_axi_rready) r_valid_reg <= 1'b0;
    end
  end

  // Load the beat registers
  // They load whenever R can move, since a cycle without a beat leaves RVALID low.
  always @(posedge clk) begin
    if (out_load) begin
      r_id_reg   <= src_id;
      r_data_reg <= src_beat;
      r_resp_reg <= src_beat_resp;
      r_last_reg <= src_last && src_done;
    end
  end

  assign s_axi_rid = r_id_reg;
  assign s_axi_rdata = r_data_reg;
  assign s_axi_rresp = r_resp_reg;
  assign s_axi_rlast = r_last_reg;
  assign s_axi_rvalid = r_valid_reg;
  assign burst_done = r_valid_reg && s_axi_rready && r_last_reg;

  // Report buffer errors
  // A read with an uncorrectable word reports that class only.
  reg err_valid_reg;
  reg [`AKG_ERR_W-1:0] err_code_reg;
  reg [SLOT_W-1:0] err_row_reg;
  wire ram2_ue = |ram2_bad;
  wire ram2_ce = |(ram_single & ram2_word_checked);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= ram2_valid_reg && (ram2_ue || ram2_ce);
    end
  end

  always @(posedge clk) begin
    err_code_reg <= ram2_ue ? `AKG_ERR_RDB_UE : `AKG_ERR_BUF_CE;
    err_row_reg  <= ram2_idx_reg;
  end

  assign err_valid = err_valid_reg;
  assign err_code  = err_code_reg;
  assign err_addr  = {{(`AKG_ADDR_W - 12) {1'b0}}, RAM_ID, {(8 - SLOT_W) {1'b0}}, err_row_reg};

endmodule
