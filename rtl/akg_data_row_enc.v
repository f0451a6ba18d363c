// Data row encoder
module akg_data_row_enc #(
    parameter WORDS  = 4,
    parameter WORD_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [        WORDS*WORD_W-1:0] data,
    output wire [WORDS*(WORD_W+CHK_W)-1:0] row
);

  localparam CODE_W = WORD_W + CHK_W;

  genvar w;

  // Encode each word
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      wire [CHK_W-1:0] check;

      akg_secded_enc #(
          .DATA_W(WORD_W),
          .CHK_W (CHK_W)
      ) u_enc (
          .data (data[w*WORD_W+:WORD_W]),
          .check(check)
      );

      assign row[w*CODE_W+:CODE_W] = {check, data[w*WORD_W+:WORD_W]};
    end
  endgenerate

endmodule
