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
  reg valid_reg;
  reg [IDX_W-1:0] head_reg;
  integer i;

  // Count the entries
  wire take = pop && valid_reg;
  wire [IDX_W-1:0] rd_ptr_inc = rd_ptr_reg + 1'b1;
  wire [IDX_W:0] count_next = count_reg + {{IDX_W{1'b0}}, push} - {{IDX_W{1'b0}}, take};

  // Read the next head ahead
  // The head is a register loaded from the entry behind it, to keep the array mux off the output.
  wire [IDX_W-1:0] head_next = (take && (count_reg != {{IDX_W{1'b0}}, 1'b1})) ?
      entry_reg[rd_ptr_inc] : ((take || !valid_reg) ? push_idx : head_reg);

  assign out_valid = valid_reg;
  assign out_idx   = head_reg;

  // Fill with every index at reset
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) entry_reg[i] <= i[IDX_W-1:0];
      rd_ptr_reg <= {IDX_W{1'b0}};
      wr_ptr_reg <= {IDX_W{1'b0}};
      count_reg  <= DEPTH[IDX_W:0];
      valid_reg  <= 1'b1;
      head_reg   <= {IDX_W{1'b0}};
    end else begin
      if (push) begin
        entry_reg[wr_ptr_reg] <= push_idx;
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (take) rd_ptr_reg <= rd_ptr_inc;
      count_reg <= count_next;
      valid_reg <= (count_next != {(IDX_W + 1) {1'b0}});
      head_reg  <= head_next;
    end
  end

endmodule
