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
    input  wire             out_ready,
    output wire [WIDTH-1:0] head_data,
    output wire             head_valid,
    output wire             out_load
);

  localparam [PTR_W:0] FULL_COUNT = DEPTH[PTR_W:0];
  localparam [PTR_W:0] NEAR_FULL_COUNT = FULL_COUNT - 1'b1;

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
  reg  [WIDTH-1:0] head_data_reg;
  reg  [WIDTH-1:0] head_data_next;
  reg  [PTR_W-1:0] head_load;
  reg              out_valid_load;
  reg  [WIDTH-1:0] out_data_load;
  reg  [WIDTH-1:0] head_data_take;
  reg  [WIDTH-1:0] head_data_bypass;
  reg  [WIDTH-1:0] head_data_stay;
  reg  [WIDTH-1:0] head_data_load;
  reg  [PTR_W-1:0] head_idle;
  reg  [PTR_W-1:0] tail_idle;
  reg  [  PTR_W:0] count_idle;
  reg              out_valid_idle;
  reg  [WIDTH-1:0] out_data_idle;
  reg  [WIDTH-1:0] head_data_idle;

  wire             load;
  wire             stored;
  wire             room;
  wire             room2;
  wire             push_any;
  wire             push_both;
  wire             store_first;
  wire             store_second;
  wire [WIDTH-1:0] first_stay;
  wire [WIDTH-1:0] first_bypass;
  wire [WIDTH-1:0] first_data;
  wire [PTR_W-1:0] head_plus1;
  wire [PTR_W-1:0] tail_plus1;
  wire [PTR_W-1:0] tail_plus2;
  wire [  PTR_W:0] count_minus1;
  wire [  PTR_W:0] count_plus1;
  wire [  PTR_W:0] count_plus2;
  reg  [  PTR_W:0] count_hold;
  reg  [  PTR_W:0] count_load;
  reg  [PTR_W-1:0] tail_hold;
  reg  [PTR_W-1:0] tail_load;

  // Decide where each push goes
  // A push bypasses the store only when the store is empty and the output register is free.
  assign load         = !out_valid_reg || out_ready;
  assign stored       = count_reg != {(PTR_W + 1) {1'b0}};
  assign room         = count_reg != FULL_COUNT;
  assign room2        = count_reg < NEAR_FULL_COUNT;
  assign push_any     = push0_valid || push1_valid;
  assign push_both    = push0_valid && push1_valid;
  assign first_stay   = (push1_valid && !push0_valid) ? push1_data : push0_data;
  assign first_bypass = push1_valid ? push1_data : push0_data;
  assign first_data   = (load && !stored) ? first_bypass : first_stay;

  // Step pointers ahead of pushes
  assign head_plus1   = head_reg + 1'b1;
  assign tail_plus1   = tail_reg + 1'b1;
  assign tail_plus2   = tail_plus1 + 1'b1;
  assign count_minus1 = count_reg - 1'b1;
  assign count_plus1  = count_reg + 1'b1;
  assign count_plus2  = count_plus1 + 1'b1;

  // Form pointer outcomes
  // A push arrives late from memory, so every sum is formed from registers and
  // the valids only select.
  always @(*) begin
    count_hold = push_both ? count_plus2 : (push_any ? count_plus1 : count_reg);
    tail_hold  = push_both ? tail_plus2 : (push_any ? tail_plus1 : tail_reg);
    if (stored) begin
      count_load = push_both ? count_plus1 : (push_any ? count_reg : count_minus1);
      tail_load  = tail_hold;
    end else begin
      count_load = {{PTR_W{1'b0}}, push_both};
      tail_load  = push_both ? tail_plus1 : tail_reg;
    end
  end

  // Compute the loaded output
  always @(*) begin
    head_load = stored ? head_plus1 : head_reg;
    out_valid_load = stored || push_any;
    if (stored) out_data_load = store_reg[head_reg];
    else if (push0_valid) out_data_load = push0_data;
    else if (push1_valid) out_data_load = push1_data;
    else out_data_load = out_data_reg;
  end

  // Look up the next head
  // The entry is kept in a register so that a user can index its own tables
  // with it in the cycle of the take. A slot written in this cycle is taken
  // from the push data.
  assign store_first  = push_any && room;
  assign store_second = push_both && room2;

  always @(*) begin
    if (store_first && tail_reg == head_plus1) head_data_take = first_stay;
    else if (store_second && tail_plus1 == head_plus1) head_data_take = push1_data;
    else head_data_take = store_reg[head_plus1];

    if (store_first && tail_reg == head_reg) head_data_bypass = first_bypass;
    else if (store_second && tail_plus1 == head_reg) head_data_bypass = push1_data;
    else head_data_bypass = store_reg[head_reg];

    if (store_first && tail_reg == head_reg) head_data_stay = first_stay;
    else if (store_second && tail_plus1 == head_reg) head_data_stay = push1_data;
    else head_data_stay = store_reg[head_reg];

    head_data_load = stored ? head_data_take : head_data_bypass;
  end

  // Choose the outcome without a take
  // An empty output register loads whether or not the consumer is ready.
  always @(*) begin
    if (out_valid_reg) begin
      head_idle      = head_reg;
      tail_idle      = tail_hold;
      count_idle     = count_hold;
      out_valid_idle = out_valid_reg;
      out_data_idle  = out_data_reg;
      head_data_idle = head_data_stay;
    end else begin
      head_idle      = head_load;
      tail_idle      = tail_load;
      count_idle     = count_load;
      out_valid_idle = out_valid_load;
      out_data_idle  = out_data_load;
      head_data_idle = head_data_load;
    end
  end

  // Apply the take last
  // The take arrives late from the consumer, so it only selects between
  // outcomes formed from registers and pushes.
  always @(*) begin
    head_next      = out_ready ? head_load : head_idle;
    tail_next      = out_ready ? tail_load : tail_idle;
    count_next     = out_ready ? count_load : count_idle;
    out_valid_next = out_ready ? out_valid_load : out_valid_idle;
    out_data_next  = out_ready ? out_data_load : out_data_idle;
    head_data_next = out_ready ? head_data_load : head_data_idle;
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
  // The two slots past the tail are free, so each is written whenever a push
  // may land in it. The pointers decide later which writes count. The first
  // slot takes push 1 when push 0 is absent or goes to the output register.
  always @(posedge clk) begin
    if (store_first) store_reg[tail_reg] <= first_data;
    if (store_second) store_reg[tail_plus1] <= push1_data;
    out_data_reg  <= out_data_next;
    head_data_reg <= head_data_next;
  end

  assign out_valid  = out_valid_reg;
  assign out_data   = out_data_reg;
  assign head_data  = head_data_reg;
  assign head_valid = stored;
  assign out_load   = load;

endmodule
