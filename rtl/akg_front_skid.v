// Two-entry skid buffer
module akg_front_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_enable,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire             in_ready,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    input  wire             out_ready
);

  reg [WIDTH-1:0] entry_reg[0:1];
  reg rd_ptr_reg;
  reg wr_ptr_reg;
  reg [1:0] count_reg;
  reg ready_reg;

  // Decode the handshakes
  wire push = in_valid && ready_reg;
  wire pop = out_valid && out_ready;
  wire [1:0] count_next = count_reg + {1'b0, push} - {1'b0, pop};

  // Drive the ports
  assign in_ready  = ready_reg;
  assign out_valid = (count_reg != 2'd0);
  assign out_data  = entry_reg[rd_ptr_reg];

  // Track occupancy and READY
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= 1'b0;
      wr_ptr_reg <= 1'b0;
      count_reg  <= 2'd0;
      ready_reg  <= 1'b0;
    end else begin
      if (push) wr_ptr_reg <= !wr_ptr_reg;
      if (pop) rd_ptr_reg <= !rd_ptr_reg;
      count_reg <= count_next;
      ready_reg <= in_enable && (count_next != 2'd2);
    end
  end

  // Store entries
  always @(posedge clk) begin
    if (push) entry_reg[wr_ptr_reg] <= in_data;
  end

endmodule
