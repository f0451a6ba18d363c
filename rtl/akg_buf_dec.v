// Buffer RAM read check
module akg_buf_dec #(
    parameter WORDS  = 8,
    parameter WORD_W = 64,
    parameter CHK_W  = 8
) (
    input  wire                            clk,
    input  wire                            load,
    input  wire [WORDS*(WORD_W+CHK_W)-1:0] row,
    output reg  [        WORDS*WORD_W-1:0] data,
    output reg  [               WORDS-1:0] single_error,
    output reg  [               WORDS-1:0] double_error
);

  wire [WORDS*WORD_W-1:0] corrected;
  wire [       WORDS-1:0] single_word;
  wire [       WORDS-1:0] double_word;

  // Correct each word
  akg_data_row_dec #(
      .WORDS (WORDS),
      .WORD_W(WORD_W),
      .CHK_W (CHK_W)
  ) u_dec (
      .row         (row),
      .data        (corrected),
      .single_error(single_word),
      .double_error(double_word)
  );

  // Register the result of each read
  // The register holds between reads, as the RAM's own output register does.
  always @(posedge clk) begin
    if (load) begin
      data         <= corrected;
      single_error <= single_word;
      double_error <= double_word;
    end
  end

endmodule
