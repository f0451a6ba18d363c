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
  // Both outcomes for the head are formed without the pop, which comes late from the consumer and
  // makes the last choice. An empty head and an unused spare may load anything, because nothing
  // reads them, so the spare loads whenever exactly one entry is held.
  wire [WIDTH-1:0] head_after_pop = (count_reg == 2'd2) ? spare_reg : in_data;
  wire [WIDTH-1:0] head_after_hold = (count_reg == 2'd0) ? in_data : head_reg;

  always @(posedge clk) begin
    head_reg <= pop ? head_after_pop : head_after_hold;
    if (count_reg == 2'd1) spare_reg <= in_data;
  end

endmodule
