// Fill merge and target returns
`include "akg_defs.vh"

module akg_data_fill #(
    parameter DEPTH = 4,
    parameter WQ_W = 4,
    parameter ROW_W = 15,
    parameter TAG_W = 23,
    parameter DEPTH_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire                      cap_valid,
    input wire                      cap_land,
    input wire [          WQ_W-1:0] cap_land_idx,
    input wire [               2:0] cap_ntgt,
    input wire [               3:0] cap_tgt_write,
    input wire [ 4*`AKG_SLOT_W-1:0] cap_tgt_slot,
    input wire [               1:0] cap_resp,
    input wire [`AKG_LINE_BITS-1:0] cap_data,
    input wire [               7:0] cap_ue,
    input wire                      cap_ret_skip,
    input wire [         ROW_W-1:0] cap_row,
    input wire [         TAG_W-1:0] cap_tag,

    input wire             write_valid,
    input wire [ROW_W-1:0] write_row,
    input wire [TAG_W-1:0] write_tag,
    input wire [      7:0] write_words,

    output wire                      wdb_req,
    output wire [   `AKG_SLOT_W-1:0] wdb_slot,
    input  wire                      wdb_grant,
    input  wire [`AKG_LINE_BITS-1:0] wdb_data,
    input  wire [              63:0] wdb_strb,
    input  wire                      wdb_ue,

    output wire            done_valid,
    output wire [WQ_W-1:0] done_idx,
    output wire [   575:0] done_data,

    output wire                      ret_req,
    output wire                      ret_write,
    output wire [   `AKG_SLOT_W-1:0] ret_slot,
    output wire [               3:0] ret_resp,
    output wire [`AKG_LINE_BITS-1:0] ret_data,
    input  wire                      ret_grant,

    output wire             rt_req,
    output wire [ROW_W-1:0] rt_row,
    output wire [TAG_W-1:0] rt_tag,
    output wire [      7:0] rt_words,
    output wire [DEPTH_W-1:0] rt_entry,
    input  wire             rt_grant,

    input  wire [  ROW_W-1:0] find_row,
    input  wire [  TAG_W-1:0] find_tag,
    output wire               find_hit,
    output wire [DEPTH_W-1:0] find_entry,
    output wire               settle_valid,
    output wire [DEPTH_W-1:0] settle_entry,
    output wire               credit_free,

    output wire [DEPTH_W:0] count
);

  localparam TGT_W = 3;
  localparam CTRL_W = 3 + 4 + 2 + 1;
  localparam LINE_BYTES = `AKG_LINE_BITS / 8;
  localparam LINE_COPIES = 4;
  localparam COPY_BITS = `AKG_LINE_BITS / LINE_COPIES;

  wire [`AKG_LINE_BITS-1:0] entry_line[0:DEPTH-1];
  reg land_reg[0:DEPTH-1];
  reg [WQ_W-1:0] land_idx_reg[0:DEPTH-1];
  reg [2:0] ntgt_reg[0:DEPTH-1];
  reg [3:0] tgt_write_reg[0:DEPTH-1];
  reg [4*`AKG_SLOT_W-1:0] tgt_slot_reg[0:DEPTH-1];
  reg [1:0] resp_reg[0:DEPTH-1];
  reg [7:0] bad_reg[0:DEPTH-1];
  reg [DEPTH-1:0] live_reg;
  reg [7:0] words_reg[0:DEPTH-1];
  reg [ROW_W-1:0] row_reg[0:DEPTH-1];
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  reg retire_reg;
  reg [ROW_W-1:0] rt_row_reg;
  reg [TAG_W-1:0] rt_tag_reg;

  reg [DEPTH-1:0] head_sel_reg;
  reg [LINE_COPIES*DEPTH-1:0] line_sel_reg;
  reg [DEPTH_W-1:0] tail_reg;
  reg tail_wrap_reg;
  reg head_wrap_reg;
  reg [DEPTH_W-1:0] head_index;
  wire [DEPTH_W:0] count_now;
  reg [3:0] issued_reg;
  reg [3:0] issued_next;
  reg ret_skip_reg[0:DEPTH-1];
  wire [TGT_W-1:0] ret_index;
  reg [1:0] inflight_reg;
  reg [1:0] inflight_next;
  reg done_reg;
  reg done_next;
  reg [TGT_W-1:0] ret_ptr_reg;
  reg [TGT_W-1:0] ret_ptr_next;
  reg [2:0] track_reg;
  reg [1:0] track_tgt_reg[0:2];
  reg [`AKG_LINE_BITS-1:0] wdb_data_reg;
  reg [63:0] wdb_strb_reg;
  reg wdb_ue_reg;
  reg [3:0] tgt_err_reg;
  reg [3:0] tgt_err_next;
  reg done_valid_reg;
  reg [WQ_W-1:0] done_idx_reg;
  reg [575:0] done_data_reg;
  wire [575:0] done_code;

  wire head_valid;
  reg head_valid_reg;
  wire head_ret_skip;
  wire last_entry;
  wire [2:0] head_ntgt;
  wire [3:0] head_tgt_write;
  wire [4*`AKG_SLOT_W-1:0] head_tgt_slot;
  wire [1:0] head_resp;
  wire [`AKG_LINE_BITS-1:0] head_line;
  wire [3:0] head_tgt_valid;
  wire [3:0] pending_write;
  reg [1:0] next_write;
  wire walking;
  wire issue;
  wire merge;
  wire finish;
  wire returning;
  wire head_retire;
  wire last_return;
  wire pop;
  reg [`AKG_LINE_BITS-1:0] merged;
  integer b;

  // Select the head line and fields
  // The line select has its own copies of the pointer to keep its fan-out off the control fields.
  // Each copy selects a quarter of the line, so that no pointer bit drives all 512 bits. The
  // first copy also enables the merges.
  reg [`AKG_LINE_BITS-1:0] head_line_sel;
  reg head_land_sel;
  reg [WQ_W-1:0] head_land_idx_sel;
  reg [4*`AKG_SLOT_W-1:0] head_tgt_slot_sel;
  reg [7:0] head_bad_sel;
  reg [7:0] head_words_sel;
  reg [ROW_W-1:0] head_row_sel;
  reg [TAG_W-1:0] head_tag_sel;
  integer i;
  integer c;

  always @* begin
    head_line_sel = {`AKG_LINE_BITS{1'b0}};
    head_land_sel = 1'b0;
    head_land_idx_sel = {WQ_W{1'b0}};
    head_tgt_slot_sel = {(4 * `AKG_SLOT_W) {1'b0}};
    head_bad_sel = 8'h00;
    head_words_sel = 8'h00;
    head_row_sel = {ROW_W{1'b0}};
    head_tag_sel = {TAG_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      head_words_sel = head_words_sel | (words_reg[i] & {8{head_sel_reg[i]}});
      head_row_sel = head_row_sel | (row_reg[i] & {ROW_W{head_sel_reg[i]}});
      head_tag_sel = head_tag_sel | (tag_reg[i] & {TAG_W{head_sel_reg[i]}});
      for (c = 0; c < LINE_COPIES; c = c + 1) begin
        head_line_sel[c*COPY_BITS+:COPY_BITS] = head_line_sel[c*COPY_BITS+:COPY_BITS] |
            (entry_line[i][c*COPY_BITS+:COPY_BITS] & {COPY_BITS{line_sel_reg[c*DEPTH+i]}});
      end
      head_bad_sel = head_bad_sel | (bad_reg[i] & {8{head_sel_reg[i]}});
      head_land_sel = head_land_sel | (land_reg[i] & head_sel_reg[i]);
      head_land_idx_sel = head_land_idx_sel | (land_idx_reg[i] & {WQ_W{head_sel_reg[i]}});
      head_tgt_slot_sel = head_tgt_slot_sel |
          (tgt_slot_reg[i] & {(4 * `AKG_SLOT_W) {head_sel_reg[i]}});
    end
  end

  // Select the next head's controls
  wire [ DEPTH-1:0] next_sel;
  reg  [CTRL_W-1:0] next_ctrl;

  assign next_sel = {head_sel_reg[DEPTH-2:0], head_sel_reg[DEPTH-1]};

  always @* begin
    next_ctrl = {CTRL_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      next_ctrl = next_ctrl |
          ({ntgt_reg[i], tgt_write_reg[i], resp_reg[i], ret_skip_reg[i]} & {CTRL_W{next_sel[i]}});
    end
  end

  // Count entries
  // The one-hot head and the wrap bits keep the late pop decision out of the adder.
  always @* begin
    head_index = {DEPTH_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (head_sel_reg[i]) head_index = head_index | i[DEPTH_W-1:0];
    end
  end

  assign count_now  = {tail_wrap_reg, tail_reg} - {head_wrap_reg, head_index};
  assign last_entry = (count_now == {{DEPTH_W{1'b0}}, 1'b1});

  // Track an empty queue
  always @(posedge clk) begin
    if (!rst_n) head_valid_reg <= 1'b0;
    else head_valid_reg <= cap_valid || (head_valid_reg && !(pop && last_entry));
  end

  assign head_valid = head_valid_reg;

  // Register the head's control fields
  // Both candidates are prepared ahead, so the late pop only selects between them.
  reg  [CTRL_W-1:0] head_ctrl_reg;
  wire [CTRL_W-1:0] cap_ctrl;
  wire [CTRL_W-1:0] popped_ctrl;
  wire [CTRL_W-1:0] kept_ctrl;

  assign cap_ctrl = {cap_ntgt, cap_tgt_write, cap_resp, cap_ret_skip};
  assign popped_ctrl = last_entry ? cap_ctrl : next_ctrl;
  assign kept_ctrl = head_valid_reg ? head_ctrl_reg : cap_ctrl;

  always @(posedge clk) begin
    head_ctrl_reg <= pop ? popped_ctrl : kept_ctrl;
  end

  assign {head_ntgt, head_tgt_write, head_resp, head_ret_skip} = head_ctrl_reg;
  assign head_tgt_slot = head_tgt_slot_sel;
  assign head_line = head_line_sel;
  assign count = count_now;

  // Read target write data in order
  assign head_tgt_valid = {head_ntgt > 3'd3, head_ntgt > 3'd2, head_ntgt > 3'd1, head_ntgt > 3'd0};
  assign pending_write = (head_resp == `AKG_RESP_OKAY) ?
      (head_tgt_write & head_tgt_valid & ~issued_reg) : 4'b0000;

  always @* begin
    casez (pending_write)
      4'b???1: next_write = 2'd0;
      4'b??10: next_write = 2'd1;
      4'b?100: next_write = 2'd2;
      default: next_write = 2'd3;
    endcase
  end

  assign walking = head_valid && (pending_write != 4'b0000);
  assign wdb_req = walking;
  assign wdb_slot = head_tgt_slot[next_write*`AKG_SLOT_W+:`AKG_SLOT_W];
  assign issue = walking && wdb_grant;
  assign merge = track_reg[2];

  // Register the write data
  // The buffer's error flag arrives late and gates every line register's enable, so it gets a
  // cycle of its own.
  always @(posedge clk) begin
    wdb_data_reg <= wdb_data;
    wdb_strb_reg <= wdb_strb;
    wdb_ue_reg   <= wdb_ue;
  end

  // Merge write data
  always @* begin
    for (b = 0; b < LINE_BYTES; b = b + 1) begin
      merged[b*8+:8] = wdb_strb_reg[b] ? wdb_data_reg[b*8+:8] : head_line[b*8+:8];
    end
  end

  // Track bad fill words
  // A target that covers a bad word whole makes it good. One that writes part of a bad word is
  // answered SLVERR and dropped whole, because the rest of that word cannot be trusted. A dropped
  // target leaves the line, its bad words and its word mask as they were.
  wire [7:0] covered;
  wire [7:0] touched;
  wire merge_apply;
  wire merge_fail;
  wire [1:0] merge_tgt;
  wire [7:0] bad_merged;
  genvar w;

  generate
    for (w = 0; w < 8; w = w + 1) begin : g_word
      assign covered[w] = &wdb_strb_reg[w*8+:8];
      assign touched[w] = |wdb_strb_reg[w*8+:8];
    end
  endgenerate

  // Check for a part-word write a cycle ahead
  // The result gates every line register's enable, so it is taken from the strobes as they
  // arrive and registered beside them. A merge in that cycle hands its updated bad words on.
  wire [7:0] arriving_touched;
  wire [7:0] arriving_covered;
  wire [7:0] bad_ahead;
  reg part_fail_reg;

  generate
    for (w = 0; w < 8; w = w + 1) begin : g_arriving
      assign arriving_touched[w] = |wdb_strb[w*8+:8];
      assign arriving_covered[w] = &wdb_strb[w*8+:8];
    end
  endgenerate

  assign bad_ahead = merge_apply ? bad_merged : head_bad_sel;

  always @(posedge clk) begin
    part_fail_reg <= (arriving_touched & ~arriving_covered & bad_ahead) != 8'h00;
  end

  assign merge_tgt = track_tgt_reg[2];
  assign merge_fail = merge && (wdb_ue_reg || part_fail_reg);
  assign merge_apply = merge && !merge_fail;
  assign bad_merged = head_bad_sel & ~covered;

  // Finish once every write has merged
  assign finish = head_valid && !walking && (inflight_reg == 2'd0) && !done_reg;

  // Encode the finished line
  // The register keeps the encoders off the work queue's data inputs. The row lands a cycle
  // later, and later ops to the row stay ordered behind it.
  akg_data_row_enc u_enc_low (
      .data(head_line[255:0]),
      .row (done_code[287:0])
  );

  akg_data_row_enc u_enc_high (
      .data(head_line[511:256]),
      .row (done_code[575:288])
  );

  always @(posedge clk) begin
    if (!rst_n) done_valid_reg <= 1'b0;
    else done_valid_reg <= finish && head_land_sel;
  end

  // Poison bad words
  // Two data bits are inverted, so every later read finds a double error.
  reg [575:0] bad_code;
  integer k;

  always @* begin
    bad_code = done_code;
    for (k = 0; k < 8; k = k + 1) begin
      if (head_bad_sel[k]) bad_code[k*72+:2] = ~done_code[k*72+:2];
    end
  end

  // Load the encoded line in every cycle
  // The queue reads it only with done_valid, a cycle after the finish, so the finish decode
  // enables only the narrow registers and not the 576 data bits.
  always @(posedge clk) begin
    if (finish) done_idx_reg <= head_land_idx_sel;
    done_data_reg <= bad_code;
  end

  assign done_valid = done_valid_reg;
  assign done_idx = done_idx_reg;
  assign done_data = done_data_reg;

  // Return one target per grant
  // The request is registered, so the first target leaves a cycle after the finish. Decided in
  // the finish cycle, it reached the write-back buffer's completion port through the return grant.
  reg ret_req_reg;
  wire [TGT_W-1:0] ret_index_next;

  assign returning = done_reg || finish;
  assign ret_index = ret_ptr_reg + {{(TGT_W - 1) {1'b0}}, head_ret_skip};
  assign ret_index_next = ret_ptr_next + {{(TGT_W - 1) {1'b0}}, head_ret_skip};

  always @(posedge clk) begin
    if (!rst_n) ret_req_reg <= 1'b0;
    else ret_req_reg <= done_next && (ret_index_next < head_ntgt);
  end

  assign ret_req = ret_req_reg;
  assign ret_write = head_tgt_write[ret_index[1:0]];
  assign ret_slot = head_tgt_slot[ret_index[1:0]*`AKG_SLOT_W+:`AKG_SLOT_W];
  wire [1:0] bad_half;
  wire ret_target_err;

  assign bad_half = {|head_bad_sel[7:4], |head_bad_sel[3:0]};
  assign ret_target_err = ret_write ? tgt_err_reg[ret_index[1:0]] : 1'b0;
  assign ret_resp = (head_resp != `AKG_RESP_OKAY) ? {head_resp, head_resp} :
      (ret_write ? {2{ret_target_err ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY}} :
       {bad_half[1] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY,
        bad_half[0] ? `AKG_RESP_SLVERR : `AKG_RESP_OKAY});
  assign ret_data = head_line;
  assign last_return = ret_req && ret_grant && (ret_index + 1'b1 >= head_ntgt);
  assign pop = returning && ((ret_index >= head_ntgt) || last_return) &&
      !(retire_reg && !rt_grant) && !(finish && head_retire);

  // Retire a line that kept uncorrectable words or whose every write was refused
  // Such a line is retired at once with the words that applied merges and later writes to the
  // line changed, so memory keeps its good copy of every other word. A line whose writes were all
  // refused is marked dirty in its tag although nothing changed it, and the retire drops it. The
  // request is registered after the finish, which keeps the finish decision off the retire
  // queue's row match.
  wire [3:0] head_writes;

  assign head_writes = head_tgt_write & head_tgt_valid;
  assign head_retire = head_land_sel && ((head_bad_sel != 8'h00) ||
      ((head_writes != 4'b0000) && ((head_writes & ~tgt_err_reg) == 4'b0000)));

  always @(posedge clk) begin
    if (!rst_n) retire_reg <= 1'b0;
    else if (pop) retire_reg <= 1'b0;
    else if (finish && head_retire) retire_reg <= 1'b1;
    else if (rt_grant) retire_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (finish) begin
      rt_row_reg <= head_row_sel;
      rt_tag_reg <= head_tag_sel;
    end
  end

  assign rt_req = retire_reg;
  assign rt_row = rt_row_reg;
  assign rt_tag = rt_tag_reg;
  assign rt_words = head_words_sel;
  assign rt_entry = head_index;
  assign settle_valid = (done_reg && !retire_reg) || pop;
  assign settle_entry = head_index;

  // Give back the retire credit of a landed fill that did not raise
  assign credit_free = pop && head_land_sel && !head_retire;

  // Find the fill that installed a line
  // A deferred eviction asks for it, and waits for that fill's retire decision when exactly one
  // entry matches.
  reg [DEPTH-1:0] find_match;
  reg [DEPTH_W-1:0] find_index;

  always @* begin
    find_index = {DEPTH_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      find_match[i] = live_reg[i] && land_reg[i] && (row_reg[i] == find_row) &&
          (tag_reg[i] == find_tag);
      if (find_match[i]) find_index = find_index | i[DEPTH_W-1:0];
    end
  end

  assign find_hit = (find_match != {DEPTH{1'b0}}) &&
      ((find_match & (find_match - 1'b1)) == {DEPTH{1'b0}});
  assign find_entry = find_index;

  // Advance the head context
  always @* begin
    issued_next = issued_reg;
    inflight_next = inflight_reg;
    done_next = done_reg;
    ret_ptr_next = ret_ptr_reg;
    tgt_err_next = tgt_err_reg;
    if (issue) issued_next[next_write] = 1'b1;
    if (merge_fail) tgt_err_next[merge_tgt] = 1'b1;
    if (issue && !merge) inflight_next = inflight_reg + 1'b1;
    if (merge && !issue) inflight_next = inflight_reg - 1'b1;
    if (finish) done_next = 1'b1;
    if (ret_req && ret_grant) ret_ptr_next = ret_ptr_reg + 1'b1;
    if (pop) begin
      issued_next = 4'b0000;
      tgt_err_next = 4'b0000;
      done_next = 1'b0;
      ret_ptr_next = {TGT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_sel_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
      line_sel_reg <= {LINE_COPIES{{(DEPTH - 1) {1'b0}}, 1'b1}};
      tail_reg <= {DEPTH_W{1'b0}};
      tail_wrap_reg <= 1'b0;
      head_wrap_reg <= 1'b0;
      issued_reg <= 4'b0000;
      tgt_err_reg <= 4'b0000;
      inflight_reg <= 2'd0;
      done_reg <= 1'b0;
      ret_ptr_reg <= {TGT_W{1'b0}};
      track_reg <= 3'b000;
      live_reg <= {DEPTH{1'b0}};
    end else begin
      if (pop) begin
        head_sel_reg <= {head_sel_reg[DEPTH-2:0], head_sel_reg[DEPTH-1]};
        for (c = 0; c < LINE_COPIES; c = c + 1) begin
          line_sel_reg[c*DEPTH+:DEPTH] <=
              {line_sel_reg[c*DEPTH+:DEPTH-1], line_sel_reg[c*DEPTH+DEPTH-1]};
        end
      end
      if (cap_valid) {tail_wrap_reg, tail_reg} <= {tail_wrap_reg, tail_reg} + 1'b1;
      if (pop && head_sel_reg[DEPTH-1]) head_wrap_reg <= !head_wrap_reg;
      issued_reg <= issued_next;
      tgt_err_reg <= tgt_err_next;
      inflight_reg <= inflight_next;
      done_reg <= done_next;
      ret_ptr_reg <= ret_ptr_next;
      track_reg <= {track_reg[1:0], issue};
      if (pop) live_reg[head_index] <= 1'b0;
      if (cap_valid) live_reg[tail_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    track_tgt_reg[0] <= next_write;
    track_tgt_reg[1] <= track_tgt_reg[0];
    track_tgt_reg[2] <= track_tgt_reg[1];
  end

  // Capture descriptors
  always @(posedge clk) begin
    if (cap_valid) begin
      land_reg[tail_reg] <= cap_land;
      land_idx_reg[tail_reg] <= cap_land_idx;
      ntgt_reg[tail_reg] <= cap_ntgt;
      tgt_write_reg[tail_reg] <= cap_tgt_write;
      tgt_slot_reg[tail_reg] <= cap_tgt_slot;
      resp_reg[tail_reg] <= cap_resp;
      bad_reg[tail_reg] <= cap_ue;
      ret_skip_reg[tail_reg] <= cap_ret_skip;
      row_reg[tail_reg] <= cap_row;
      tag_reg[tail_reg] <= cap_tag;
    end
    if (merge_apply) bad_reg[head_index] <= bad_merged;
  end

  // Collect the words that applied merges and writes to the line changed
  // A write to the way's previous line can land after the capture, when it waited behind another
  // write to the row, so a write counts only when its tag is the line's.
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (cap_valid && (tail_reg == i[DEPTH_W-1:0])) words_reg[i] <= 8'h00;
      else
        words_reg[i] <= words_reg[i] | ((merge_apply && head_sel_reg[i]) ? touched : 8'h00) |
            ((write_valid && (write_row == row_reg[i]) && (write_tag == tag_reg[i])) ?
            write_words : 8'h00);
    end
  end

  // Capture and merge lines
  // Each line is its own register, which keeps the array out of memory inference.
  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      reg [`AKG_LINE_BITS-1:0] line_reg;

      always @(posedge clk) begin
        if (merge_apply && line_sel_reg[e]) line_reg <= merged;
        else if (cap_valid && (tail_reg == e)) line_reg <= cap_data;
      end

      assign entry_line[e] = line_reg;
    end
  endgenerate

endmodule
