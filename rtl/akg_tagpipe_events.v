// Tag pipeline counter and error events
`include "akg_defs.vh"

module akg_tagpipe_events #(
    parameter PARTS  = 4,
    parameter PEND_W = 4
) (
    input wire clk,
    input wire rst_n,
    input wire access_valid,
    input wire access_hit,
    input wire evict_valid,
    input wire wback_valid,
    input wire [`AKG_PART_W-1:0] part,
    input wire tag_err_valid,
    input wire [`AKG_ERR_W-1:0] tag_err_code,
    input wire [`AKG_ADDR_W-1:0] tag_err_addr,
    input wire state_err_valid,
    input wire [`AKG_ADDR_W-1:0] state_err_addr,
    output reg tp_evt_valid,
    output reg [`AKG_EVT_W-1:0] tp_evt_kind,
    output reg [`AKG_PART_W-1:0] tp_evt_part,
    output reg tp_err_valid,
    output reg [`AKG_ERR_W-1:0] tp_err_code,
    output reg [`AKG_ADDR_W-1:0] tp_err_addr,
    output wire evt_overflow,
    output wire err_overflow
);

  localparam PEND_MAX = {PEND_W{1'b1}};

  reg [PEND_W-1:0] evict_pend_reg[0:PARTS-1];
  reg [PEND_W-1:0] wback_pend_reg[0:PARTS-1];
  reg [PEND_W-1:0] evict_pend_next[0:PARTS-1];
  reg [PEND_W-1:0] wback_pend_next[0:PARTS-1];
  reg drain_valid;
  reg drain_wback;
  reg [`AKG_PART_W-1:0] drain_part;
  reg state_pend_reg;
  reg [`AKG_ADDR_W-1:0] state_pend_addr_reg;
  reg evt_overflow_next;
  integer p;

  // Pick one queued eviction or write-back event
  always @* begin
    drain_valid = 1'b0;
    drain_wback = 1'b0;
    drain_part  = {`AKG_PART_W{1'b0}};
    for (p = PARTS - 1; p >= 0; p = p - 1) begin
      if (wback_pend_reg[p] != {PEND_W{1'b0}}) begin
        drain_valid = 1'b1;
        drain_wback = 1'b1;
        drain_part  = p[`AKG_PART_W-1:0];
      end
    end
    for (p = PARTS - 1; p >= 0; p = p - 1) begin
      if (evict_pend_reg[p] != {PEND_W{1'b0}}) begin
        drain_valid = 1'b1;
        drain_wback = 1'b0;
        drain_part  = p[`AKG_PART_W-1:0];
      end
    end
  end

  // Queue evictions and write-backs behind the access event
  always @* begin
    evt_overflow_next = 1'b0;
    for (p = 0; p < PARTS; p = p + 1) begin
      evict_pend_next[p] = evict_pend_reg[p];
      wback_pend_next[p] = wback_pend_reg[p];
      if (!access_valid && drain_valid && (drain_part == p[`AKG_PART_W-1:0]) && !drain_wback)
        evict_pend_next[p] = evict_pend_next[p] - 1'b1;
      if (!access_valid && drain_valid && (drain_part == p[`AKG_PART_W-1:0]) && drain_wback)
        wback_pend_next[p] = wback_pend_next[p] - 1'b1;
      if (evict_valid && (part == p[`AKG_PART_W-1:0])) begin
        if (evict_pend_next[p] == PEND_MAX) evt_overflow_next = 1'b1;
        else evict_pend_next[p] = evict_pend_next[p] + 1'b1;
      end
      if (wback_valid && (part == p[`AKG_PART_W-1:0])) begin
        if (wback_pend_next[p] == PEND_MAX) evt_overflow_next = 1'b1;
        else wback_pend_next[p] = wback_pend_next[p] + 1'b1;
      end
    end
  end

  assign evt_overflow = evt_overflow_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (p = 0; p < PARTS; p = p + 1) begin
        evict_pend_reg[p] <= {PEND_W{1'b0}};
        wback_pend_reg[p] <= {PEND_W{1'b0}};
      end
    end else begin
      for (p = 0; p < PARTS; p = p + 1) begin
        evict_pend_reg[p] <= evict_pend_next[p];
        wback_pend_reg[p] <= wback_pend_next[p];
      end
    end
  end

  // Register the counter event
  always @(posedge clk) begin
    if (!rst_n) begin
      tp_evt_valid <= 1'b0;
      tp_evt_kind  <= `AKG_EVT_HIT;
      tp_evt_part  <= {`AKG_PART_W{1'b0}};
    end else if (access_valid) begin
      tp_evt_valid <= 1'b1;
      tp_evt_kind  <= access_hit ? `AKG_EVT_HIT : `AKG_EVT_MISS;
      tp_evt_part  <= part;
    end else begin
      tp_evt_valid <= drain_valid;
      tp_evt_kind  <= drain_wback ? `AKG_EVT_WBACK : `AKG_EVT_EVICT;
      tp_evt_part  <= drain_part;
    end
  end

  // Hold a state error while a tag error takes the port
  assign err_overflow = state_err_valid && tag_err_valid && state_pend_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_pend_reg      <= 1'b0;
      state_pend_addr_reg <= {`AKG_ADDR_W{1'b0}};
      tp_err_valid        <= 1'b0;
      tp_err_code         <= `AKG_ERR_NONE;
      tp_err_addr         <= {`AKG_ADDR_W{1'b0}};
    end else if (tag_err_valid) begin
      tp_err_valid <= 1'b1;
      tp_err_code  <= tag_err_code;
      tp_err_addr  <= tag_err_addr;
      if (state_err_valid && !state_pend_reg) begin
        state_pend_reg      <= 1'b1;
        state_pend_addr_reg <= state_err_addr;
      end
    end else if (state_pend_reg) begin
      tp_err_valid <= 1'b1;
      tp_err_code <= `AKG_ERR_STATE;
      tp_err_addr <= state_pend_addr_reg;
      state_pend_reg <= state_err_valid;
      state_pend_addr_reg <= state_err_addr;
    end else begin
      tp_err_valid <= state_err_valid;
      tp_err_code  <= state_err_valid ? `AKG_ERR_STATE : `AKG_ERR_NONE;
      tp_err_addr  <= state_err_addr;
    end
  end

endmodule
