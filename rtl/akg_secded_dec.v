// SECDED decoder
module akg_secded_dec #(
    parameter DATA_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [DATA_W-1:0] data,
    input  wire [ CHK_W-1:0] check,
    output reg  [DATA_W-1:0] corrected,
    output wire              single_error,
    output wire              double_error
);

  localparam HAM_W = CHK_W - 1;

  // Return the codeword position of data bit index, skipping powers of two
  function integer data_position;
    input integer index;
    integer p;
    integer count;
    begin
      p = 2;
      count = -1;
      while (count < index) begin
        p = p + 1;
        if ((p & (p - 1)) != 0) count = count + 1;
      end
      data_position = p;
    end
  endfunction

  wire [CHK_W-1:0] expected;
  wire [HAM_W-1:0] syndrome;
  wire             parity_flip;
  integer          i;
  integer          bit_position;

  akg_secded_enc #(
      .DATA_W(DATA_W),
      .CHK_W (CHK_W)
  ) u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome     = expected[HAM_W-1:0] ^ check[HAM_W-1:0];
  assign parity_flip  = expected[CHK_W-1] ^ check[CHK_W-1] ^ (^syndrome);
  assign single_error = parity_flip;
  assign double_error = !parity_flip && (syndrome != {HAM_W{1'b0}});

  // Flip the data bit the syndrome names
  always @* begin
    corrected = data;
    for (i = 0; i < DATA_W; i = i + 1) begin
      bit_position = data_position(i);
      if (parity_flip && ({{(32 - HAM_W) {1'b0}}, syndrome} == bit_position)) corrected[i] = !data[i];
    end
  end

endmodule
