// Burst geometry and protocol checks
module akg_front_geom (
    input  wire [11:0] addr,
    input  wire [ 7:0] len,
    input  wire [ 2:0] size,
    input  wire [ 1:0] burst,
    output wire        bad,
    output wire [ 6:0] extra_ops,
    output wire [ 5:0] end_off,
    output wire [ 2:0] size_eff,
    output wire [ 4:0] bytes_mask,
    output wire        wrap_small,
    output wire [ 8:0] region_mask,
    output wire [ 2:0] line_mask
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] BURST_WRAP = 2'b10;
  localparam [1:0] BURST_RSVD = 2'b11;
  localparam [2:0] SIZE_MAX = 3'd5;

  // Decode the burst type
  wire size_ok = (size <= SIZE_MAX);
  wire is_incr = (burst == BURST_INCR);
  wire is_wrap = (burst == BURST_WRAP);
  wire is_fixed = (burst == BURST_FIXED);

  // Clamp size for the arithmetic
  assign size_eff   = size_ok ? size : SIZE_MAX;
  assign bytes_mask = ~(5'h1f << size_eff);

  // Find the last byte of the burst
  // The last byte is taken as (addr | bytes_mask) + (len << size), which needs no decrement.
  wire [13:0] len_bytes = {6'd0, len} << size_eff;
  wire [6:0] low_sum = {1'b0, addr[5:0] | {1'b0, bytes_mask}} + {1'b0, len_bytes[5:0]};
  wire cross_4k = (({2'b00, addr[11:6]} + len_bytes[13:6] + {7'd0, low_sum[6]}) >= 8'd64);
  assign end_off = low_sum[5:0];

  // Size the wrap region
  assign region_mask = len_bytes[8:0] | {4'd0, bytes_mask};
  assign wrap_small = (region_mask[8:6] == 3'd0);
  assign line_mask = region_mask[8:6];

  // Check wrap length and alignment
  wire wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire wrap_aligned = ((addr[4:0] & bytes_mask) == 5'd0);

  // Count line ops after the first
  wire [6:0] incr_extra = {1'b0, len_bytes[11:6]} + {6'd0, low_sum[6]};
  wire [6:0] wrap_extra = wrap_small ? 7'd0 : ({4'd0, line_mask} + {6'd0, (addr[5:0] != 6'd0)});
  assign extra_ops = is_incr ? incr_extra : (is_wrap ? wrap_extra : 7'd0);

  // Flag malformed bursts
  assign bad = !size_ok
      || (burst == BURST_RSVD)
      || (is_incr && cross_4k)
      || (is_wrap && (!wrap_len_ok || !wrap_aligned))
      || (is_fixed && (len > 8'd15));

endmodule
