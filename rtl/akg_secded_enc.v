// SECDED encoder
module akg_secded_enc #(
    parameter DATA_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [DATA_W-1:0] data,
    output wire [ CHK_W-1:0] check
);

  localparam HAM_W = CHK_W - 1;

  // Map data bits to positions
  // Bit i of the result's row j is set when data bit i feeds Hamming bit j.
  function [HAM_W*DATA_W-1:0] coverage_masks;
    input integer unused;
    integer i;
    integer j;
    integer p;
    begin
      coverage_masks = {HAM_W * DATA_W{1'b0}};
      p = 2;
      for (i = 0; i < DATA_W; i = i + 1) begin
        p = p + 1;
        while ((p & (p - 1)) == 0) p = p + 1;
        for (j = 0; j < HAM_W; j = j + 1) coverage_masks[j*DATA_W+i] = p[j];
      end
    end
  endfunction

  // Select the data bits whose position has an even number of ones
  // The overall parity bit covers the data and the Hamming bits, and every Hamming bit is itself
  // a parity of data bits, so the overall bit is the parity of these data bits alone. Forming it
  // from the data keeps it off the end of the Hamming trees.
  function [DATA_W-1:0] even_mask;
    input [HAM_W*DATA_W-1:0] masks;
    integer i;
    integer j;
    reg ones;
    begin
      for (i = 0; i < DATA_W; i = i + 1) begin
        ones = 1'b1;
        for (j = 0; j < HAM_W; j = j + 1) ones = ones ^ masks[j*DATA_W+i];
        even_mask[i] = ones;
      end
    end
  endfunction

  localparam [HAM_W*DATA_W-1:0] MASKS = coverage_masks(0);
  localparam [DATA_W-1:0] EVEN = even_mask(MASKS);

  wire [HAM_W-1:0] hamming;

  // Form Hamming bits
  genvar j;
  generate
    for (j = 0; j < HAM_W; j = j + 1) begin : g_hamming
      assign hamming[j] = ^(data & MASKS[j*DATA_W+:DATA_W]);
    end
  endgenerate

  assign check = {^(data & EVEN), hamming};

endmodule
