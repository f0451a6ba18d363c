// SECDED encoder
module akg_secded_enc #(
    parameter DATA_W = 64,
    parameter CHK_W  = 8
) (
    input  wire [DATA_W-1:0] data,
    output wire [ CHK_W-1:0] check
);

  localparam HAM_W = CHK_W - 1;

  // Return the codeword position of data bit index, skipping powers of two
  function integer code_position;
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
      code_position = p;
    end
  endfunction

  reg [HAM_W-1:0] hamming;
  integer i;
  integer j;

  // Form Hamming bits
  always @* begin
    hamming = {HAM_W{1'b0}};
    for (i = 0; i < DATA_W; i = i + 1) begin
      for (j = 0; j < HAM_W; j = j + 1) begin
        if (((code_position(i) >> j) & 1) == 1) hamming[j] = hamming[j] ^ data[i];
      end
    end
  end

  assign check = {^{data, hamming}, hamming};

endmodule
