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

  // The oldest entry always sits in the head register, so the output has no read mux.
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] spare_reg;
  reg [1:0] count_reg;
  reg ready_reg;

  // Decode the handshakes
  wire push = in_valid && ready_reg;
  wire pop = out_valid && out_ready;
  wire [1:0] count_next = count_reg + {1'b0, push} - {1'b0, pop};
  wire head_free = (count_reg == 2'd0) || ((count_reg == 2'd1) && pop);

  // Drive the ports
  assign in_ready  = ready_reg;
  assign out_valid = (count_reg != 2'd0);
  assign out_data  = head_reg;

  // Track occupancy and READY
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 2'd0;
      ready_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      ready_reg <= in_enable && (count_next != 2'd2);
    end
  end

  // Store entries
  // READY is low while both entries are full, so a push never meets a full buffer.
  always @(posedge clk) begin
    if (push && head_free) head_reg <= in_data;
    else if (pop && (count_reg == 2'd2)) head_reg <= spare_reg;
    if (push && !head_free) spare_reg <= in_data;
  end

endmodule
