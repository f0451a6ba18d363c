// Data bubble requests
module akg_data_hold #(
    parameter CREDIT_W = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire enable,
    input  wire free,
    input  wire blocked,
    input  wire throttle,
    input  wire throttle_half,
    output wire hold_req
);

  localparam [CREDIT_W-1:0] CREDIT_MAX = {CREDIT_W{1'b1}};

  reg hold_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg [CREDIT_W-1:0] credit_next;
  reg [CREDIT_W-1:0] credit_kept;
  reg [CREDIT_W-1:0] credit_added;
  wire hold_next;

  // Request bubbles
  // Each request is a credit until a free cycle arrives. A half throttle asks in every other
  // cycle, which leaves T0 cycles for the retires that drain it.
  assign hold_next = enable && (throttle || (throttle_half && !hold_reg) ||
      (blocked && (credit_reg == {CREDIT_W{1'b0}})));

  // Precompute both credit values
  always @* begin
    credit_kept = credit_reg;
    if (free && (credit_kept != {CREDIT_W{1'b0}})) credit_kept = credit_kept - 1'b1;
    credit_added = credit_kept;
    if (credit_added != CREDIT_MAX) credit_added = credit_added + 1'b1;
    credit_next = hold_next ? credit_added : credit_kept;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg   <= 1'b0;
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      hold_reg   <= hold_next;
      credit_reg <= credit_next;
    end
  end

  assign hold_req = hold_reg;

endmodule
