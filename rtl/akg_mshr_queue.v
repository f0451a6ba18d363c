// Entry number queue with output register
module akg_mshr_queue #(
    parameter DEPTH = 32,
    parameter WIDTH = 5,
    parameter PTR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push0_valid,
    input  wire [WIDTH-1:0] push0_data,
    input  wire             push1_valid,
    input  wire [WIDTH-1:0] push1_data,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    input  wire             out_ready
);

  reg  [WIDTH-1:0] store_reg      [0:DEPTH-1];
  reg  [PTR_W-1:0] head_reg;
  reg  [PTR_W-1:0] head_next;
  reg  [PTR_W-1:0] tail_reg;
  reg  [PTR_W-1:0] tail_next;
  reg  [  PTR_W:0] count_reg;
  reg  [  PTR_W:0] count_next;
  reg              out_valid_reg;
  reg              out_valid_next;
  reg  [WIDTH-1:0] out_data_reg;
  reg  [WIDTH-1:0] out_data_next;

  wire             load;
  wire             stored;
  wire             bypass0;
  wire             bypass1;
  wire             write0;
  wire             write1;
  wire             pop;
  wire [PTR_W-1:0] tail_second;

  // Decide where each push goes
  // A push bypasses the store only when the store is empty and the output register is free.
  assign load        = !out_valid_reg || out_ready;
  assign stored      = (count_reg != {(PTR_W + 1) {1'b0}});
  assign bypass0     = load && !stored && push0_valid;
  assign bypass1     = load && !stored && !push0_valid && push1_valid;
  assign write0      = push0_valid && !bypass0;
  assign write1      = push1_valid && !bypass1;
  assign pop         = load && stored;
  assign tail_second = write0 ? tail_reg + 1'b1 : tail_reg;

  // Compute pointers and output
  always @(*) begin
    head_next = pop ? head_reg + 1'b1 : head_reg;
    tail_next = tail_reg + {{(PTR_W - 1) {1'b0}}, write0} + {{(PTR_W - 1) {1'b0}}, write1};
    count_next = count_reg + {{PTR_W{1'b0}}, write0} + {{PTR_W{1'b0}}, write1} -
        {{PTR_W{1'b0}}, pop};
    out_valid_next = out_valid_reg;
    out_data_next = out_data_reg;
    if (load) begin
      out_valid_next = stored || push0_valid || push1_valid;
      if (stored) out_data_next = store_reg[head_reg];
      else if (push0_valid) out_data_next = push0_data;
      else if (push1_valid) out_data_next = push1_data;
    end
  end

  // Update control state
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {PTR_W{1'b0}};
      tail_reg      <= {PTR_W{1'b0}};
      count_reg     <= {(PTR_W + 1) {1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      head_reg      <= head_next;
      tail_reg      <= tail_next;
      count_reg     <= count_next;
      out_valid_reg <= out_valid_next;
    end
  end

  // Write the store and output data
  always @(posedge clk) begin
    if (write0) store_reg[tail_reg] <= push0_data;
    if (write1) store_reg[tail_second] <= push1_data;
    out_data_reg <= out_data_next;
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;

endmodule
