// Read burst splitter
`include "akg_defs.vh"

module akg_front_rsplit #(
    parameter PARTS = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ar_valid,
    input  wire [ `AKG_SID_W-1:0] ar_id,
    input  wire [`AKG_ADDR_W-1:0] ar_addr,
    input  wire [            7:0] ar_len,
    input  wire [            1:0] ar_burst,
    input  wire [            1:0] ar_user,
    input  wire                   ar_geom_bad,
    input  wire [            6:0] ar_geom_extra_ops,
    input  wire [            5:0] ar_geom_end_off,
    input  wire [            2:0] ar_geom_size,
    input  wire [            4:0] ar_geom_bytes_mask,
    input  wire                   ar_geom_wrap_small,
    input  wire [            5:0] ar_geom_region_mask,
    input  wire [            2:0] ar_geom_line_mask,
    output wire                   ar_pop,
    input  wire                   slot_valid,
    input  wire [`AKG_SLOT_W-1:0] slot_idx,
    output wire                   req_valid,
    output wire [`AKG_LINE_W-1:0] req_line,
    output wire [`AKG_PART_W-1:0] req_part,
    output wire [            1:0] req_half,
    input  wire                   grant,
    input  wire [ `AKG_QID_W-1:0] grant_qid,
    output wire                   sd_wr_valid,
    output wire [`AKG_SLOT_W-1:0] sd_wr_slot,
    output wire [ `AKG_SID_W-1:0] sd_wr_id,
    output wire [            5:0] sd_wr_off,
    output wire [            2:0] sd_wr_size,
    output wire [            5:0] sd_wr_mask,
    output wire [            7:0] sd_wr_beats,
    output wire                   sd_wr_last,
    output wire                   sd_fix_valid,
    output wire [`AKG_SLOT_W-1:0] sd_fix_slot,
    output wire [            7:0] sd_fix_beats,
    output wire                   kill_valid,
    output wire [ `AKG_QID_W-1:0] kill_qid,
    output wire                   revisit_valid,
    output wire [`AKG_LINE_W-1:0] revisit_line,
    output wire                   err_valid,
    output wire [`AKG_ADDR_W-1:0] err_addr,
    input  wire                   err_ready
);

  localparam LINE_W = `AKG_LINE_W;
  localparam SLOT_W = `AKG_SLOT_W;
  localparam SID_W = `AKG_SID_W;
  localparam QID_W = `AKG_QID_W;
  localparam ADDR_W = `AKG_ADDR_W;
  localparam PART_W = `AKG_PART_W;
  localparam [2:0] PARTS_LIMIT = PARTS[2:0];

  // Hold the burst after its first op
  reg               busy_reg;
  reg  [LINE_W-1:0] line_reg;
  reg  [       6:0] left_reg;
  reg  [       5:0] start_reg;
  reg  [       5:0] end_reg;
  reg  [       2:0] size_reg;
  reg  [       4:0] bytes_mask_reg;
  reg  [       7:0] len_reg;
  reg  [       1:0] burst_reg;
  reg               wrap_small_reg;
  reg  [       5:0] region_mask_reg;
  reg  [       2:0] line_mask_reg;
  reg  [ SID_W-1:0] id_reg;
  reg  [PART_W-1:0] part_reg;
  reg               revisit_reg;
  reg  [LINE_W-1:0] revisit_line_reg;

  // Hold the latest first op's check
  reg               check_valid_reg;
  reg  [ QID_W-1:0] check_qid_reg;
  reg  [SLOT_W-1:0] check_slot_reg;
  reg  [       7:0] check_len_reg;
  reg               err_valid_reg;
  reg  [ADDR_W-1:0] err_addr_reg;

  // Count the beats of one op
  function [7:0] op_beats;
    input first_op;
    input [5:0] start;
    input [5:0] end_off;
    input [2:0] size;
    input [4:0] bytes_mask;
    input [7:0] len;
    input [1:0] burst;
    input wrap_small;
    input [5:0] region_mask;
    input last_op;
    reg incr;
    reg wrap;
    reg fixed;
    reg single;
    reg [5:0] low;
    reg [5:0] high;
    begin
      incr = (burst == `AKG_BURST_INCR);
      wrap = (burst == `AKG_BURST_WRAP);
      fixed = !incr && !wrap;
      single = fixed || (wrap && wrap_small);
      if (fixed) begin
        low  = start;
        high = start | {1'b0, bytes_mask};
      end else if (single) begin
        low  = start & ~region_mask;
        high = start | region_mask;
      end else if (wrap) begin
        low  = first_op ? start : 6'd0;
        high = (last_op && (start != 6'd0)) ? (start - 6'd1) : 6'h3f;
      end else begin
        low  = first_op ? start : 6'd0;
        high = last_op ? end_off : 6'h3f;
      end
      op_beats = single ? len : {2'b00, (high >> size) - (low >> size)};
    end
  endfunction

  wire              part_bad = ({1'b0, ar_user} >= PARTS_LIMIT);
  wire              check_bad = ar_geom_bad || part_bad;

  // Select the op source
  wire              first = !busy_reg;
  wire [LINE_W-1:0] cur_line = first ? ar_addr[ADDR_W-1:6] : line_reg;
  wire [       5:0] cur_start = first ? ar_addr[5:0] : start_reg;
  wire [       5:0] cur_end = first ? ar_geom_end_off : end_reg;
  wire [       2:0] cur_size = first ? ar_geom_size : size_reg;
  wire [       4:0] cur_bytes_mask = first ? ar_geom_bytes_mask : bytes_mask_reg;
  wire [       7:0] cur_len = first ? ar_len : len_reg;
  wire [       1:0] cur_burst = first ? ar_burst : burst_reg;
  wire              cur_wrap_small = first ? ar_geom_wrap_small : wrap_small_reg;
  wire [       5:0] cur_region_mask = first ? ar_geom_region_mask : region_mask_reg;
  wire [       2:0] cur_line_mask = first ? ar_geom_line_mask : line_mask_reg;
  wire [ SID_W-1:0] cur_id = first ? ar_id : id_reg;
  wire [PART_W-1:0] cur_part = first ? (part_bad ? {PART_W{1'b0}} : ar_user) : part_reg;
  wire              cur_last = first ? (ar_geom_extra_ops == 7'd0) : (left_reg == 7'd1);

  wire              is_incr = (cur_burst == `AKG_BURST_INCR);
  wire              is_wrap = (cur_burst == `AKG_BURST_WRAP);
  wire              is_fixed = !is_incr && !is_wrap;
  wire              one_line = is_fixed || (is_wrap && cur_wrap_small);

  // Find the halves the op touches
  wire              wrap_end_upper = cur_start[5] && (cur_start[4:0] != 5'd0);
  reg               lo_upper;
  reg               hi_upper;
  always @(*) begin
    if (is_fixed) begin
      lo_upper = cur_start[5];
      hi_upper = cur_start[5];
    end else if (one_line) begin
      lo_upper = cur_start[5] && !cur_region_mask[5];
      hi_upper = cur_start[5] || cur_region_mask[5];
    end else if (is_wrap) begin
      lo_upper = first && cur_start[5];
      hi_upper = (cur_last && (cur_start != 6'd0)) ? wrap_end_upper : 1'b1;
    end else begin
      lo_upper = first && cur_start[5];
      hi_upper = cur_last ? cur_end[5] : 1'b1;
    end
  end

  // Count beats and step pattern
  // The count is formed for a first op from the AR fields and for a later op from the held
  // fields, and only the result is chosen by the busy flag, which keeps that flag's fan-out
  // ahead of the subtractor.
  wire [7:0] first_beats = op_beats(
      1'b1,
      ar_addr[5:0],
      ar_geom_end_off,
      ar_geom_size,
      ar_geom_bytes_mask,
      ar_len,
      ar_burst,
      ar_geom_wrap_small,
      ar_geom_region_mask,
      ar_geom_extra_ops == 7'd0
  );
  wire [7:0] next_beats = op_beats(
      1'b0,
      start_reg,
      end_reg,
      size_reg,
      bytes_mask_reg,
      len_reg,
      burst_reg,
      wrap_small_reg,
      region_mask_reg,
      left_reg == 7'd1
  );
  wire [7:0] beats = first ? first_beats : next_beats;
  wire [5:0] step_mask = is_fixed ? 6'd0 : (one_line ? cur_region_mask : 6'h3f);

  // Step to the next line
  wire [LINE_W-1:0] next_line = is_wrap ?
      {cur_line[LINE_W-1:3], (cur_line[2:0] & ~cur_line_mask) |
       ((cur_line[2:0] + 3'd1) & cur_line_mask)} :
      {cur_line[LINE_W-1:6], cur_line[5:0] + 6'd1};

  // Request an enqueue
  // A new burst waits while an error event is unsent, so the event register cannot overflow.
  assign req_valid = slot_valid && (busy_reg || (ar_valid && !err_valid_reg));
  assign req_line = cur_line;
  assign req_part = cur_part;
  assign req_half = {hi_upper, !lo_upper};
  assign ar_pop = grant && first;

  // Write the slot descriptor
  assign sd_wr_valid = grant;
  assign sd_wr_slot = slot_idx;
  assign sd_wr_id = cur_id;
  assign sd_wr_off = first ? cur_start : 6'd0;
  assign sd_wr_size = cur_size;
  assign sd_wr_mask = step_mask;
  assign sd_wr_beats = beats;
  assign sd_wr_last = cur_last;

  // Cancel a malformed burst
  // Its first op is still enqueued and is killed one cycle after the grant, ending the burst.
  assign sd_fix_valid = check_valid_reg;
  assign sd_fix_slot = check_slot_reg;
  assign sd_fix_beats = check_len_reg;
  assign kill_valid = check_valid_reg;
  assign kill_qid = check_qid_reg;
  assign err_valid = err_valid_reg;
  assign err_addr = err_addr_reg;

  // Flag a WRAP burst's revisited line
  // A write to the first line must not issue between the two ops that read it, or the read would
  // return one part of the line from before the write and the other from after it.
  assign revisit_valid = busy_reg && revisit_reg;
  assign revisit_line = revisit_line_reg;

  // Advance the burst
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      revisit_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      if (grant) busy_reg <= first ? (!cur_last && !check_bad) : !cur_last;
      if (grant && first) revisit_reg <= is_wrap && !one_line && (cur_start != 6'd0);
      check_valid_reg <= grant && first && check_bad;
      if (grant && first && check_bad) err_valid_reg <= 1'b1;
      else if (err_ready) err_valid_reg <= 1'b0;
    end
  end

  // Hold the burst fields
  always @(posedge clk) begin
    if (grant) begin
      line_reg <= next_line;
      left_reg <= first ? ar_geom_extra_ops : (left_reg - 7'd1);
    end
    if (grant && first) begin
      start_reg <= cur_start;
      end_reg <= cur_end;
      size_reg <= cur_size;
      bytes_mask_reg <= cur_bytes_mask;
      len_reg <= cur_len;
      burst_reg <= cur_burst;
      wrap_small_reg <= cur_wrap_small;
      region_mask_reg <= cur_region_mask;
      line_mask_reg <= cur_line_mask;
      id_reg <= cur_id;
      part_reg <= cur_part;
      revisit_line_reg <= cur_line;
      check_qid_reg <= grant_qid;
      check_slot_reg <= slot_idx;
      check_len_reg <= ar_len;
    end
    if (grant && first && check_bad) err_addr_reg <= ar_addr;
  end

endmodule
