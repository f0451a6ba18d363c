// SECDED decoder
module akg_secded_dec #(
    parameter DATA_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [DATA_W-1:0] data,
    input  wire [ CHK_W-1:0] check,
    output wire [DATA_W-1:0] corrected,
    output wire              single_error,
    output wire              double_error
);

  localparam HAM_W = CHK_W - 1;

  // Map data bits to positions
  function [HAM_W*DATA_W-1:0] data_positions;
    input integer unused;
    integer i;
    integer p;
    begin
      data_positions = {HAM_W * DATA_W{1'b0}};
      p = 2;
      for (i = 0; i < DATA_W; i = i + 1) begin
        p = p + 1;
        while ((p & (p - 1)) == 0) p = p + 1;
        data_positions[i*HAM_W+:HAM_W] = p[HAM_W-1:0];
      end
    end
  endfunction

  localparam [HAM_W*DATA_W-1:0] POSITIONS = data_positions(0);

  wire [CHK_W-1:0] expected;
  wire [HAM_W-1:0] syndrome;
  wire             parity_flip;

  akg_secded_enc #(
      .DATA_W(DATA_W),
      .CHK_W (CHK_W)
  ) u_enc (
      .data (data),
      .check(expected)
  );

  // Leave out the encoder's overall parity
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_parity = expected[CHK_W-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the overall parity from the received word
  // It equals the encoder's parity against the stored bit with the syndrome folded in, but is
  // formed beside the syndrome instead of behind it, which shortens the path to the correction.
  assign syndrome     = expected[HAM_W-1:0] ^ check[HAM_W-1:0];
  assign parity_flip  = ^{data, check};
  assign single_error = parity_flip;
  assign double_error = !parity_flip && (syndrome != {HAM_W{1'b0}});

  // Correct the named bit
  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_correct
      assign corrected[i] = data[i] ^ (parity_flip && (syndrome == POSITIONS[i*HAM_W+:HAM_W]));
    end
  endgenerate

endmodule
