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
    output wire                      burst_done
);

  localparam SLOTS = `AKG_SLOTS;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam SID_W = `AKG_SID_W;
  localparam BEAT_W = `AKG_BEAT_W;
  localparam LINE_BITS = `AKG_LINE_BITS;
  localparam LQ_DEPTH = 4;
  localparam LQ_W = 2;
  // Descriptor: id, offset, size, step mask, beats - 1, last, error, response
  localparam DESC_W = SID_W + 6 + 3 + 6 + 8 + 1 + 1 + 4;

  // Slot state
  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] ready_reg;
  reg [SLOTS-1:0] head_reg;
  reg [SLOTS-1:0] tail_reg;
  reg [SLOTS-1:0] has_succ_reg;
  reg [SLOT_W-1:0] succ_reg[0:SLOTS-1];
  reg [SID_W-1:0] id_reg[0:SLOTS-1];
  reg [5:0] off_reg[0:SLOTS-1];
  reg [2:0] size_reg[0:SLOTS-1];
  reg [5:0] mask_reg[0:SLOTS-1];
  reg [7:0] beats_reg[0:SLOTS-1];
  reg [SLOTS-1:0] last_reg;
  reg [SLOTS-1:0] err_reg;
  reg [3:0] resp_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] rr_reg;

  // Read pipeline and line queue
  reg ram1_valid_reg;
  reg ram2_valid_reg;
  reg [DESC_W-1:0] ram1_desc_reg;
  reg [DESC_W-1:0] ram2_desc_reg;
  reg [LINE_BITS-1:0] lq_data_reg[0:LQ_DEPTH-1];
  reg [DESC_W-1:0] lq_desc_reg[0:LQ_DEPTH-1];
  reg [LQ_W-1:0] lq_rd_reg;
  reg [LQ_W-1:0] lq_wr_reg;
  reg [LQ_W:0] lq_count_reg;

  // R output register
  reg r_valid_reg;
  reg [SID_W-1:0] r_id_reg;
  reg [BEAT_W-1:0] r_data_reg;
  reg [1:0] r_resp_reg;
  reg r_last_reg;

  integer i;

  // Allocate slots
  wire free_push;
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
      .push(free_push),
      .push_idx(free_idx)
  );


  // Pick a drainable slot
  // A slot drains once its line is back and every older slot of its ID has been picked.
  wire [SLOTS-1:0] eligible = valid_reg & ready_reg & head_reg;
  wire [LQ_W+1:0] in_flight = {1'b0, lq_count_reg} + {{LQ_W{1'b0}}, ram1_valid_reg}
      + {{LQ_W{1'b0}}, ram2_valid_reg};
  wire credit = (in_flight < LQ_DEPTH);

  reg [SLOT_W-1:0] rr_idx;
  reg rr_found;
  reg rr_wrap_found;
  reg [SLOT_W-1:0] rr_wrap_idx;
  always @(*) begin
    rr_found = 1'b0;
    rr_idx = {SLOT_W{1'b0}};
    rr_wrap_found = 1'b0;
    rr_wrap_idx = {SLOT_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) begin
        rr_wrap_found = 1'b1;
        rr_wrap_idx   = i[SLOT_W-1:0];
        if (i > rr_reg) begin
          rr_found = 1'b1;
          rr_idx   = i[SLOT_W-1:0];
        end
      end
    end
  end

  // Bypass a returning line that is already at the head of its ID
  // Only with no buffer read in flight, because those are older in R order.
  wire bypass = ret_valid && valid_reg[ret_slot] && head_reg[ret_slot] && credit &&
      !ram1_valid_reg && !ram2_valid_reg;
  wire ram_pick = !bypass && credit && rr_wrap_found;
  wire [SLOT_W-1:0] ram_idx = rr_found ? rr_idx : rr_wrap_idx;
  wire pick = bypass || ram_pick;
  wire [SLOT_W-1:0] pick_idx = bypass ? ret_slot : ram_idx;

  assign free_push = pick;
  assign free_idx  = pick_idx;

  // Link each new slot behind the youngest slot of its ID
  reg [SLOTS-1:0] link_match;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      link_match[i] = valid_reg[i] && tail_reg[i] && (id_reg[i] == sd_wr_id) &&
          !(pick && (pick_idx == i[SLOT_W-1:0]));
    end
  end
  wire link_any = |link_match;
  wire [SLOT_W-1:0] pick_succ = succ_reg[pick_idx];
  wire pick_has_succ = has_succ_reg[pick_idx];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {SLOTS{1'b0}};
      ready_reg <= {SLOTS{1'b0}};
      head_reg <= {SLOTS{1'b0}};
      tail_reg <= {SLOTS{1'b0}};
      has_succ_reg <= {SLOTS{1'b0}};
      rr_reg <= {SLOT_W{1'b0}};
    end else begin
      if (pick) begin
        valid_reg[pick_idx] <= 1'b0;
        if (pick_has_succ) head_reg[pick_succ] <= 1'b1;
      end
      if (ram_pick) rr_reg <= ram_idx;
      if (ret_valid) ready_reg[ret_slot] <= 1'b1;
      if (killed_valid) ready_reg[killed_slot] <= 1'b1;
      if (sd_wr_valid) begin
        for (i = 0; i < SLOTS; i = i + 1) begin
          if (link_match[i]) begin
            tail_reg[i] <= 1'b0;
            has_succ_reg[i] <= 1'b1;
          end
        end
        valid_reg[sd_wr_slot] <= 1'b1;
        ready_reg[sd_wr_slot] <= 1'b0;
        head_reg[sd_wr_slot] <= !link_any;
        tail_reg[sd_wr_slot] <= 1'b1;
        has_succ_reg[sd_wr_slot] <= 1'b0;
      end
    end
  end

  // Store descriptors
  always @(posedge clk) begin
    if (sd_wr_valid) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (link_match[i]) succ_reg[i] <= sd_wr_slot;
      end
      id_reg[sd_wr_slot] <= sd_wr_id;
      off_reg[sd_wr_slot] <= sd_wr_off;
      size_reg[sd_wr_slot] <= sd_wr_size;
      mask_reg[sd_wr_slot] <= sd_wr_mask;
      beats_reg[sd_wr_slot] <= sd_wr_beats;
      last_reg[sd_wr_slot] <= sd_wr_last;
      err_reg[sd_wr_slot] <= 1'b0;
    end
    if (sd_fix_valid) begin
      beats_reg[sd_fix_slot] <= sd_fix_beats;
      last_reg[sd_fix_slot]  <= 1'b1;
      err_reg[sd_fix_slot]   <= 1'b1;
    end
    if (ret_valid) resp_reg[ret_slot] <= ret_resp;
  end

  // Look up descriptors
  wire [DESC_W-1:0] pick_desc = {
    id_reg[ram_idx],
    off_reg[ram_idx],
    size_reg[ram_idx],
    mask_reg[ram_idx],
    beats_reg[ram_idx],
    last_reg[ram_idx],
    err_reg[ram_idx],
    resp_reg[ram_idx]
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

  // Read the buffer
  wire [LINE_BITS-1:0] ram_rd_data;

  akg_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_BITS)
  ) u_rdb (
      .clk(clk),
      .rd_en(ram_pick),
      .rd_addr(ram_idx),
      .rd_data(ram_rd_data),
      .wr_en(ret_valid),
      .wr_addr(ret_slot),
      .wr_data(ret_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ram1_valid_reg <= 1'b0;
      ram2_valid_reg <= 1'b0;
    end else begin
      ram1_valid_reg <= ram_pick;
      ram2_valid_reg <= ram1_valid_reg;
    end
  end

  always @(posedge clk) begin
    ram1_desc_reg <= pick_desc;
    ram2_desc_reg <= ram1_desc_reg;
  end

  // Select the line that supplies the next beat
  wire in_valid = ram2_valid_reg || bypass;
  wire [DESC_W-1:0] in_desc = bypass ? bypass_desc : ram2_desc_reg;
  wire [LINE_BITS-1:0] in_data = bypass ? ret_data : ram_rd_data;

  wire lq_empty = (lq_count_reg == {(LQ_W + 1) {1'b0}});
  wire src_valid = !lq_empty || in_valid;
  wire [DESC_W-1:0] src_desc = lq_empty ? in_desc : lq_desc_reg[lq_rd_reg];
  wire [LINE_BITS-1:0] src_data = lq_empty ? in_data : lq_data_reg[lq_rd_reg];

  wire [SID_W-1:0] src_id;
  wire [5:0] src_off;
  wire [2:0] src_size;
  wire [5:0] src_mask;
  wire [7:0] src_beats;
  wire src_last;
  wire src_err;
  wire [3:0] src_resp;
  assign {src_id, src_off, src_size, src_mask, src_beats, src_last, src_err, src_resp} = src_desc;

  // Step the beat offset
  wire [5:0] size_bytes = 6'd1 << src_size;
  wire [5:0] aligned_off = src_off & ~(size_bytes - 6'd1);
  wire [5:0] next_off = (src_off & ~src_mask) | ((aligned_off + size_bytes) & src_mask);
  wire src_done = (src_beats == 8'd0);
  wire [DESC_W-1:0] stepped_desc = {
    src_id, next_off, src_size, src_mask, src_beats - 8'd1, src_last, src_err, src_resp
  };

  // Emit a beat
  wire out_load = !r_valid_reg || s_axi_rready;
  wire emit = out_load && src_valid;
  wire lq_pop = emit && !lq_empty && src_done;
  wire lq_step = emit && !lq_empty && !src_done;
  wire lq_push = in_valid && (!lq_empty || !emit || !src_done);
  wire [DESC_W-1:0] push_desc = (lq_empty && emit) ? stepped_desc : in_desc;

  always @(posedge clk) begin
    if (!rst_n) begin
      lq_rd_reg <= {LQ_W{1'b0}};
      lq_wr_reg <= {LQ_W{1'b0}};
      lq_count_reg <= {(LQ_W + 1) {1'b0}};
    end else begin
      if (lq_pop) lq_rd_reg <= lq_rd_reg + 1'b1;
      if (lq_push) lq_wr_reg <= lq_wr_reg + 1'b1;
      lq_count_reg <= lq_count_reg + {{LQ_W{1'b0}}, lq_push} - {{LQ_W{1'b0}}, lq_pop};
    end
  end

  always @(posedge clk) begin
    if (lq_step) lq_desc_reg[lq_rd_reg] <= stepped_desc;
    if (lq_push) begin
      lq_desc_reg[lq_wr_reg] <= push_desc;
      lq_data_reg[lq_wr_reg] <= in_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else begin
      if (emit) r_valid_reg <= 1'b1;
      else if (s_axi_rready) r_valid_reg <= 1'b0;
    end
  end

  // Error beats carry zero data
  always @(posedge clk) begin
    if (emit) begin
      r_id_reg <= src_id;
      r_data_reg <= src_err ? {BEAT_W{1'b0}} :
          (src_off[5] ? src_data[LINE_BITS-1:BEAT_W] : src_data[BEAT_W-1:0]);
      r_resp_reg <= src_err ? `AKG_RESP_SLVERR : (src_off[5] ? src_resp[3:2] : src_resp[1:0]);
      r_last_reg <= src_last && src_done;
    end
  end

  assign s_axi_rid = r_id_reg;
  assign s_axi_rdata = r_data_reg;
  assign s_axi_rresp = r_resp_reg;
  assign s_axi_rlast = r_last_reg;
  assign s_axi_rvalid = r_valid_reg;
  assign burst_done = r_valid_reg && s_axi_rready && r_last_reg;

endmodule
