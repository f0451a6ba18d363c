// Free index list
module akg_front_freelist #(
    parameter DEPTH = 64,
    parameter IDX_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    output wire             out_valid,
    output wire [IDX_W-1:0] out_idx,
    input  wire             pop,
    input  wire             push,
    input  wire [IDX_W-1:0] push_idx
);

  reg [IDX_W-1:0] entry_reg[0:DEPTH-1];
  reg [IDX_W-1:0] rd_ptr_reg;
  reg [IDX_W-1:0] wr_ptr_reg;
  reg [IDX_W:0] count_reg;
  integer i;

  assign out_valid = (count_reg != {(IDX_W + 1) {1'b0}});
  assign out_idx   = entry_reg[rd_ptr_reg];

  // Fill with every index at reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) entry_reg[i] <= i[IDX_W-1:0];
      rd_ptr_reg <= {IDX_W{1'b0}};
      wr_ptr_reg <= {IDX_W{1'b0}};
      count_reg  <= DEPTH[IDX_W:0];
    end else begin
      if (push) begin
        entry_reg[wr_ptr_reg] <= push_idx;
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop && out_valid) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{IDX_W{1'b0}}, push} - {{IDX_W{1'b0}}, (pop && out_valid)};
    end
  end

endmodule
