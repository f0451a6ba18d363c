// Data row decoder
module akg_data_row_dec #(
    parameter WORDS  = 4,
    parameter WORD_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [WORDS*(WORD_W+CHK_W)-1:0] row,
    output wire [        WORDS*WORD_W-1:0] data,
    output wire [               WORDS-1:0] single_error,
    output wire [               WORDS-1:0] double_error
);

  localparam CODE_W = WORD_W + CHK_W;

  genvar w;

  // Correct each word
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      wire [WORD_W-1:0] corrected;

      akg_secded_dec #(
          .DATA_W(WORD_W),
          .CHK_W (CHK_W)
      ) u_dec (
          .data        (row[w*CODE_W+:WORD_W]),
          .check       (row[w*CODE_W+WORD_W+:CHK_W]),
          .corrected   (corrected),
          .single_error(single_error[w]),
          .double_error(double_error[w])
      );

      assign data[w*WORD_W+:WORD_W] = corrected;
    end
  endgenerate

endmodule
