// Burst geometry and protocol checks
module akg_front_geom (
    input  wire [11:0] addr,
    input  wire [ 7:0] len,
    input  wire [ 2:0] size,
    input  wire [ 1:0] burst,
    output wire        bad,
    output wire [ 6:0] nops,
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

  wire size_ok = (size <= SIZE_MAX);
  wire is_incr = (burst == BURST_INCR);
  wire is_wrap = (burst == BURST_WRAP);
  wire is_fixed = (burst == BURST_FIXED);

  // Clamp size for the arithmetic
  assign size_eff   = size_ok ? size : SIZE_MAX;
  assign bytes_mask = ~(5'h1f << size_eff);

  // Find the last byte of the burst
  // The last byte is (addr | bytes_mask) + (len << size), which needs no separate decrement.
  wire [13:0] len_bytes = {6'd0, len} << size_eff;
  wire [13:0] end_addr = {2'b00, addr | {7'd0, bytes_mask}} + len_bytes;
  wire        cross_4k = (end_addr[13:12] != 2'b00);
  assign end_off = end_addr[5:0];

  // Size the wrap region
  assign region_mask = len_bytes[8:0] | {4'd0, bytes_mask};
  assign wrap_small = (region_mask[8:6] == 3'd0);
  assign line_mask = region_mask[8:6];
  wire wrap_len_ok = (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
  wire wrap_aligned = ((addr[4:0] & bytes_mask) == 5'd0);

  // Count line ops
  wire [6:0] incr_nops = {1'b0, end_addr[11:6]} - {1'b0, addr[11:6]} + 7'd1;
  wire [6:0] wrap_nops = wrap_small ? 7'd1 :
      ({4'd0, line_mask} + 7'd1 + {6'd0, (addr[5:0] != 6'd0)});
  assign nops = is_incr ? incr_nops : (is_wrap ? wrap_nops : 7'd1);

  // Flag malformed bursts
  assign bad = !size_ok
      || (burst == BURST_RSVD)
      || (is_incr && cross_4k)
      || (is_wrap && (!wrap_len_ok || !wrap_aligned))
      || (is_fixed && (len > 8'd15));

endmodule
