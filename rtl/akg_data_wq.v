// Data work queue
`include "akg_defs.vh"

module akg_data_wq #(
    parameter DEPTH   = 16,
    parameter ROW_W   = 15,
    parameter WBUF_W  = 4,
    parameter DEPTH_W = $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input wire push_valid,
    input wire push_defer,
    input wire push_rewrite,
    input wire push_ready,
    input wire [ROW_W-1:0] push_row,
    input wire [1:0] push_halves,
    input wire [`AKG_DOP_W-1:0] push_kind,
    input wire [`AKG_SLOT_W-1:0] push_slot,
    input wire [1:0] push_half,
    input wire [1:0] push_half_full,
    input wire [WBUF_W-1:0] push_wbuf,
    input wire [575:0] push_data,
    output wire [DEPTH_W-1:0] tail_idx,
    output wire [DEPTH_W:0] count,

    input  wire [ROW_W-1:0] query_row,
    output wire             query_write_hit,
    input  wire [ROW_W-1:0] check_row,
    output wire             check_hit,

    input wire               upd_valid,
    input wire [DEPTH_W-1:0] upd_idx,
    input wire               upd_cancel,
    input wire [      575:0] upd_data,
    input wire               fill_valid,
    input wire [DEPTH_W-1:0] fill_idx,
    input wire [      575:0] fill_data,

    output wire head_valid,
    output wire head_defer,
    output wire head_ready,
    output wire [DEPTH_W-1:0] head_idx,
    output wire [ROW_W-1:0] head_row,
    output wire [1:0] head_halves,
    output wire [575:0] head_data,
    output wire [`AKG_DOP_W-1:0] head_kind,
    output wire [`AKG_SLOT_W-1:0] head_slot,
    output wire [1:0] head_half,
    output wire [1:0] head_half_full,
    output wire [WBUF_W-1:0] head_wbuf,
    input wire land_go,
    input wire reissue_go
);

  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] valid_next;
  reg [DEPTH-1:0] defer_reg;
  reg [DEPTH-1:0] defer_next;
  reg [DEPTH-1:0] rewrite_reg;
  reg [DEPTH-1:0] rewrite_next;
  reg [DEPTH-1:0] ready_reg;
  reg [DEPTH-1:0] ready_next;
  reg [DEPTH-1:0] cancel_reg;
  reg [DEPTH-1:0] cancel_next;
  reg [ROW_W-1:0] row_reg[0:DEPTH-1];
  reg [1:0] halves_reg[0:DEPTH-1];
  reg [`AKG_DOP_W-1:0] kind_reg[0:DEPTH-1];
  reg [`AKG_SLOT_W-1:0] slot_reg[0:DEPTH-1];
  reg [1:0] half_reg[0:DEPTH-1];
  reg [1:0] half_full_reg[0:DEPTH-1];
  reg [WBUF_W-1:0] wbuf_reg[0:DEPTH-1];
  reg [575:0] data_reg[0:DEPTH-1];
  reg [DEPTH_W-1:0] head_reg;
  reg [DEPTH_W-1:0] head_next;
  reg [DEPTH_W-1:0] tail_reg;
  reg [DEPTH_W-1:0] tail_next;
  reg [DEPTH_W:0] count_reg;
  reg [DEPTH_W:0] count_next;

  wire head_cancel;
  wire head_convert;
  wire pop;
  reg [DEPTH-1:0] query_match;
  reg [DEPTH-1:0] check_match;
  integer i;

  // Head entry
  assign head_valid = valid_reg[head_reg];
  assign head_defer = defer_reg[head_reg];
  assign head_ready = valid_reg[head_reg] && !defer_reg[head_reg] && ready_reg[head_reg] &&
      !cancel_reg[head_reg];
  assign head_idx = head_reg;
  assign head_row = row_reg[head_reg];
  assign head_halves = halves_reg[head_reg];
  assign head_data = data_reg[head_reg];
  assign head_kind = kind_reg[head_reg];
  assign head_slot = slot_reg[head_reg];
  assign head_half = half_reg[head_reg];
  assign head_half_full = half_full_reg[head_reg];
  assign head_wbuf = wbuf_reg[head_reg];
  assign tail_idx = tail_reg;
  assign count = count_reg;

  // Pop a landed, cancelled or reissued head; a reissued write stays as its own land entry
  assign head_cancel = valid_reg[head_reg] && !defer_reg[head_reg] && cancel_reg[head_reg];
  assign head_convert = reissue_go && (kind_reg[head_reg] == `AKG_DOP_WRITE);
  assign pop = land_go || head_cancel || (reissue_go && !head_convert);

  // Match rows against pending writes
  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      query_match[i] = valid_reg[i] && (row_reg[i] == query_row) &&
          ((!defer_reg[i] && !rewrite_reg[i]) || (defer_reg[i] && (kind_reg[i] == `AKG_DOP_WRITE)));
      check_match[i] = valid_reg[i] && (row_reg[i] == check_row) &&
          (!defer_reg[i] || (kind_reg[i] == `AKG_DOP_WRITE));
    end
  end

  assign query_write_hit = |query_match;
  assign check_hit = |check_match;

  // Update entry state
  always @* begin
    valid_next = valid_reg;
    defer_next = defer_reg;
    rewrite_next = rewrite_reg;
    ready_next = ready_reg;
    cancel_next = cancel_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    count_next = count_reg;

    if (upd_valid) begin
      ready_next[upd_idx]  = 1'b1;
      cancel_next[upd_idx] = upd_cancel;
    end
    if (fill_valid) ready_next[fill_idx] = 1'b1;

    if (head_convert) begin
      defer_next[head_reg]  = 1'b0;
      ready_next[head_reg]  = 1'b0;
      cancel_next[head_reg] = 1'b0;
    end

    if (pop) begin
      valid_next[head_reg] = 1'b0;
      head_next = head_reg + 1'b1;
    end

    if (push_valid) begin
      valid_next[tail_reg] = 1'b1;
      defer_next[tail_reg] = push_defer;
      rewrite_next[tail_reg] = push_rewrite;
      ready_next[tail_reg] = push_ready;
      cancel_next[tail_reg] = 1'b0;
      tail_next = tail_reg + 1'b1;
    end

    count_next = count_reg + {{DEPTH_W{1'b0}}, push_valid} - {{DEPTH_W{1'b0}}, pop};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      defer_reg <= {DEPTH{1'b0}};
      rewrite_reg <= {DEPTH{1'b0}};
      ready_reg <= {DEPTH{1'b0}};
      cancel_reg <= {DEPTH{1'b0}};
      head_reg <= {DEPTH_W{1'b0}};
      tail_reg <= {DEPTH_W{1'b0}};
      count_reg <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      defer_reg <= defer_next;
      rewrite_reg <= rewrite_next;
      ready_reg <= ready_next;
      cancel_reg <= cancel_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      count_reg <= count_next;
    end
  end

  // Store entry fields and data
  always @(posedge clk) begin
    if (push_valid) begin
      row_reg[tail_reg] <= push_row;
      halves_reg[tail_reg] <= push_halves;
      kind_reg[tail_reg] <= push_kind;
      slot_reg[tail_reg] <= push_slot;
      half_reg[tail_reg] <= push_half;
      half_full_reg[tail_reg] <= push_half_full;
      wbuf_reg[tail_reg] <= push_wbuf;
      data_reg[tail_reg] <= push_data;
    end
    if (head_convert) halves_reg[head_reg] <= half_reg[head_reg];
    if (upd_valid) data_reg[upd_idx] <= upd_data;
    if (fill_valid) data_reg[fill_idx] <= fill_data;
  end

endmodule
