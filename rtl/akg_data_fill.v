// Fill merge and target returns
`include "akg_defs.vh"

module akg_data_fill #(
    parameter DEPTH = 4,
    parameter WQ_W = 4,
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
    input wire                      cap_ret_skip,

    output wire                      wdb_req,
    output wire [   `AKG_SLOT_W-1:0] wdb_slot,
    input  wire                      wdb_grant,
    input  wire [`AKG_LINE_BITS-1:0] wdb_data,
    input  wire [              63:0] wdb_strb,

    output wire            done_valid,
    output wire [WQ_W-1:0] done_idx,
    output wire [   575:0] done_data,

    output wire                      ret_req,
    output wire                      ret_write,
    output wire [   `AKG_SLOT_W-1:0] ret_slot,
    output wire [               3:0] ret_resp,
    output wire [`AKG_LINE_BITS-1:0] ret_data,
    input  wire                      ret_grant,

    output wire [DEPTH_W:0] count
);

  localparam TGT_W = 3;
  localparam LINE_BYTES = `AKG_LINE_BITS / 8;

  reg [`AKG_LINE_BITS-1:0] line_reg[0:DEPTH-1];
  reg land_reg[0:DEPTH-1];
  reg [WQ_W-1:0] land_idx_reg[0:DEPTH-1];
  reg [2:0] ntgt_reg[0:DEPTH-1];
  reg [3:0] tgt_write_reg[0:DEPTH-1];
  reg [4*`AKG_SLOT_W-1:0] tgt_slot_reg[0:DEPTH-1];
  reg [1:0] resp_reg[0:DEPTH-1];

  reg [DEPTH_W-1:0] head_reg;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W:0] count_reg;
  reg [3:0] issued_reg;
  reg [3:0] issued_next;
  reg ret_skip_reg[0:DEPTH-1];
  wire [DEPTH_W-1:0] head_next_idx;
  wire [TGT_W-1:0] ret_index;
  reg [1:0] inflight_reg;
  reg [1:0] inflight_next;
  reg done_reg;
  reg done_next;
  reg [TGT_W-1:0] ret_ptr_reg;
  reg [TGT_W-1:0] ret_ptr_next;
  reg [1:0] track_reg;

  assign head_next_idx = head_reg + 1'b1;

  wire head_valid;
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
  wire last_return;
  wire pop;
  reg [`AKG_LINE_BITS-1:0] merged;
  integer b;

  assign head_valid = (count_reg != {(DEPTH_W + 1) {1'b0}});
  assign head_ntgt = ntgt_reg[head_reg];
  assign head_tgt_write = tgt_write_reg[head_reg];
  assign head_tgt_slot = tgt_slot_reg[head_reg];
  assign head_resp = resp_reg[head_reg];
  assign head_line = line_reg[head_reg];
  assign count = count_reg;

  // Read write data of the targets in order; an error response merges nothing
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
  assign merge = track_reg[1];

  // Apply write data over the line
  always @* begin
    for (b = 0; b < LINE_BYTES; b = b + 1) begin
      merged[b*8+:8] = wdb_strb[b] ? wdb_data[b*8+:8] : head_line[b*8+:8];
    end
  end

  // Finish once every write has merged
  assign finish = head_valid && !walking && (inflight_reg == 2'd0) && !done_reg;
  assign done_valid = finish && land_reg[head_reg];
  assign done_idx = land_idx_reg[head_reg];

  akg_data_row_enc u_enc_low (
      .data(head_line[255:0]),
      .row (done_data[287:0])
  );

  akg_data_row_enc u_enc_high (
      .data(head_line[511:256]),
      .row (done_data[575:288])
  );

  // Return one target per granted cycle, starting in the finishing cycle
  assign returning = done_reg || finish;
  assign ret_index = ret_ptr_reg + {{(TGT_W - 1) {1'b0}}, ret_skip_reg[head_reg]};
  assign ret_req = returning && (ret_index < head_ntgt);
  assign ret_write = head_tgt_write[ret_index[1:0]];
  assign ret_slot = head_tgt_slot[ret_index[1:0]*`AKG_SLOT_W+:`AKG_SLOT_W];
  assign ret_resp = {head_resp, head_resp};
  assign ret_data = head_line;
  assign last_return = ret_req && ret_grant && (ret_index + 1'b1 >= head_ntgt);
  assign pop = returning && ((ret_index >= head_ntgt) || last_return);

  // Advance the head context
  always @* begin
    issued_next = issued_reg;
    inflight_next = inflight_reg;
    done_next = done_reg;
    ret_ptr_next = ret_ptr_reg;
    if (issue) issued_next[next_write] = 1'b1;
    if (issue && !merge) inflight_next = inflight_reg + 1'b1;
    if (merge && !issue) inflight_next = inflight_reg - 1'b1;
    if (finish) done_next = 1'b1;
    if (ret_req && ret_grant) ret_ptr_next = ret_ptr_reg + 1'b1;
    if (pop) begin
      issued_next = 4'b0000;
      done_next = 1'b0;
      ret_ptr_next = {TGT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {DEPTH_W{1'b0}};
      tail_reg <= {DEPTH_W{1'b0}};
      count_reg <= {(DEPTH_W + 1) {1'b0}};
      issued_reg <= 4'b0000;
      inflight_reg <= 2'd0;
      done_reg <= 1'b0;
      ret_ptr_reg <= {TGT_W{1'b0}};
      track_reg <= 2'b00;
    end else begin
      if (pop) head_reg <= head_next_idx;
      if (cap_valid) tail_reg <= tail_reg + 1'b1;
      count_reg <= count_reg + {{DEPTH_W{1'b0}}, cap_valid} - {{DEPTH_W{1'b0}}, pop};
      issued_reg <= issued_next;
      inflight_reg <= inflight_next;
      done_reg <= done_next;
      ret_ptr_reg <= ret_ptr_next;
      track_reg <= {track_reg[0], issue};
    end
  end

  // Capture descriptors and merge write data
  always @(posedge clk) begin
    if (cap_valid) begin
      line_reg[tail_reg] <= cap_data;
      land_reg[tail_reg] <= cap_land;
      land_idx_reg[tail_reg] <= cap_land_idx;
      ntgt_reg[tail_reg] <= cap_ntgt;
      tgt_write_reg[tail_reg] <= cap_tgt_write;
      tgt_slot_reg[tail_reg] <= cap_tgt_slot;
      resp_reg[tail_reg] <= cap_resp;
      ret_skip_reg[tail_reg] <= cap_ret_skip;
    end
    if (merge) line_reg[head_reg] <= merged;
  end

endmodule
