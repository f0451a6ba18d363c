// APB port checker

module akg_apb_port_chk #(
    parameter WAYS = 16,
    parameter SETS = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4
) (
    input wire        clk,
    input wire        rst_n,
    input wire [11:0] s_apb_paddr,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    input wire        s_apb_pready,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pslverr,
    input wire        irq
);

  localparam GROUPS = WAYS / 4;
  localparam [31:0] BUILD0 = {8'd0, 8'(PARTS), 8'($clog2(SETS)), 8'(WAYS)};
  localparam [31:0] BUILD1 = {16'd0, 8'(WBUFS), 8'(MSHRS)};
  localparam FLT_ROWS = 4;

  // Word offsets
  localparam [9:0] W_STATUS = 10'h004;
  localparam [9:0] W_IRQ_STATUS = 10'h005;
  localparam [9:0] W_IRQ_ENABLE = 10'h006;
  localparam [9:0] W_MAINT_CMD = 10'h008;
  localparam [9:0] W_MAINT_STATUS = 10'h009;
  localparam [9:0] W_MAINT_BASE_LO = 10'h00A;
  localparam [9:0] W_MAINT_BASE_HI = 10'h00B;
  localparam [9:0] W_MAINT_LINES = 10'h00C;
  localparam [9:0] W_MAINT_SETWAY = 10'h00D;
  localparam [9:0] W_SCRUB_CTRL = 10'h00E;
  localparam [9:0] W_ERR_STATUS = 10'h010;
  localparam [9:0] W_ERR_ADDR_HI = 10'h012;
  localparam [9:0] W_ERR_COUNT = 10'h018;
  localparam [9:0] W_GMASK = 10'h020;
  localparam [9:0] W_FLT_STATUS = 10'h030;
  localparam [9:0] W_FLT_CLEAR = 10'h031;
  localparam [9:0] W_FLT_DROP_LO = 10'h032;
  localparam [9:0] W_FLT_DROP_HI = 10'h033;
  localparam [9:0] W_FLT_LINE = 10'h034;
  localparam [9:0] W_COUNTER = 10'h040;

  // Decode the register map
  wire [9:0] word = s_apb_paddr[11:2];
  wire is_const = word <= 10'h003;
  wire is_irq = word == W_IRQ_STATUS || word == W_IRQ_ENABLE;
  wire is_maint = word >= W_MAINT_CMD && word <= W_MAINT_SETWAY;
  wire is_err = word >= W_ERR_STATUS && word <= W_ERR_ADDR_HI;
  wire is_err_count = word >= W_ERR_COUNT && word < W_ERR_COUNT + 8;
  wire is_gmask = word >= W_GMASK && word < W_GMASK + PARTS;
  wire is_flt = word >= W_FLT_STATUS && word < W_FLT_LINE + 2 * FLT_ROWS;
  wire is_flt_line = word >= W_FLT_LINE && word < W_FLT_LINE + 2 * FLT_ROWS;
  wire is_counter = word >= W_COUNTER && word < W_COUNTER + 4 * PARTS;
  wire mapped = is_const || word == W_STATUS || is_irq || is_maint || word == W_SCRUB_CTRL ||
      is_err || is_err_count ||
      is_gmask || is_flt || is_counter;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  wire read_done = done && !s_apb_pwrite;
  wire write_done = done && s_apb_pwrite;
  reg [31:0] const_value;

  always @* begin
    case (word)
      10'h000: const_value = 32'h414b_4753;
      10'h001: const_value = 32'h0000_0003;
      10'h002: const_value = BUILD0;
      default: const_value = BUILD1;
    endcase
  end

  // Keep the lanes whose strobe is high
  function automatic [31:0] merge(input [31:0] old_value, input [31:0] new_value,
                                  input [3:0] strobe);
    for (int b = 0; b < 4; b++) if (strobe[b]) old_value[8*b+:8] = new_value[8*b+:8];
    return old_value;
  endfunction

  // Follow the registers that only software writes
  reg [2:0] irq_enable_reg;
  reg [31:0] base_lo_reg;
  reg [7:0] base_hi_reg;
  reg [31:0] lines_reg;
  reg [23:0] setway_reg;
  reg [31:0] scrub_ctrl_reg;
  reg [GROUPS-1:0] gmask_reg[PARTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg <= 3'd0;
      base_lo_reg <= 32'd0;
      base_hi_reg <= 8'd0;
      lines_reg <= 32'd0;
      setway_reg <= 24'd0;
      scrub_ctrl_reg <= 32'h0000_0401;
      for (int p = 0; p < PARTS; p++) gmask_reg[p] <= {GROUPS{1'b1}};
    end else if (write_done) begin
      if (word == W_IRQ_ENABLE && s_apb_pstrb[0]) irq_enable_reg <= s_apb_pwdata[2:0];
      if (word == W_MAINT_BASE_LO)
        base_lo_reg <= merge(base_lo_reg, s_apb_pwdata, s_apb_pstrb) & 32'hFFFF_FFC0;
      if (word == W_MAINT_BASE_HI && s_apb_pstrb[0]) base_hi_reg <= s_apb_pwdata[7:0];
      if (word == W_MAINT_LINES) lines_reg <= merge(lines_reg, s_apb_pwdata, s_apb_pstrb);
      if (word == W_MAINT_SETWAY)
        setway_reg <= merge({8'd0, setway_reg}, s_apb_pwdata, s_apb_pstrb) & 32'h00FF_FFFF;
      if (word == W_SCRUB_CTRL)
        scrub_ctrl_reg <= merge(scrub_ctrl_reg, s_apb_pwdata, s_apb_pstrb) & 32'hFFFF_FF01;
      for (int p = 0; p < PARTS; p++)
      if (word == W_GMASK + p && s_apb_pstrb[0]) gmask_reg[p] <= s_apb_pwdata[GROUPS-1:0];
    end
  end

  reg [31:0] plain_value;
  reg is_plain;

  always @* begin
    is_plain = 1'b1;
    plain_value = 32'd0;
    case (word)
      W_IRQ_ENABLE: plain_value = {29'd0, irq_enable_reg};
      W_MAINT_BASE_LO: plain_value = base_lo_reg;
      W_MAINT_BASE_HI: plain_value = {24'd0, base_hi_reg};
      W_MAINT_LINES: plain_value = lines_reg;
      W_MAINT_SETWAY: plain_value = {8'd0, setway_reg};
      W_SCRUB_CTRL: plain_value = scrub_ctrl_reg;
      default: begin
        is_plain = is_gmask;
        for (int p = 0; p < PARTS; p++)
        if (word == W_GMASK + p) plain_value[GROUPS-1:0] = gmask_reg[p];
      end
    endcase
  end

  // Sort out the command writes that must be refused whatever the engine is doing
  wire [1:0] cmd_scope = s_apb_pwdata[3:2];
  wire [1:0] cmd_part = s_apb_pwdata[5:4];
  wire cmd_write = write_done && word == W_MAINT_CMD && s_apb_pstrb[0];
  wire cmd_outside = setway_reg[15:0] >= SETS || setway_reg[23:16] >= WAYS;
  wire cmd_bad = cmd_scope == 2'd3 || cmd_part >= PARTS || (cmd_scope == 2'd1 && cmd_outside);

  // Keep the setup phase to compare the access phase against
  reg setup_seen_reg;
  reg [11:0] setup_addr_reg;
  reg setup_write_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      setup_seen_reg <= 1'b0;
    end else begin
      setup_seen_reg <= s_apb_psel && !s_apb_penable;
      setup_addr_reg <= s_apb_paddr;
      setup_write_reg <= s_apb_pwrite;
    end
  end

  // Reset: no transfer is taken
  // Reset is synchronous, so PREADY is defined from the second edge with rst_n low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_apb_pready);

  // Every access phase completes at once
  a_no_wait :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) access |-> s_apb_pready);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      access && setup_seen_reg |-> s_apb_paddr == setup_addr_reg &&
      s_apb_pwrite == setup_write_reg);

  // Errors for unmapped addresses and for refused commands only
  a_slverr :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && !cmd_write |-> s_apb_pslverr == !mapped);

  a_cmd_refused :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      cmd_write && cmd_bad |-> s_apb_pslverr);

  // Unmapped reads return zero
  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && !mapped |-> s_apb_prdata == 32'd0);

  // Fixed registers read their build values
  a_const_value :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && is_const |-> s_apb_prdata == const_value);

  // Registers that only software writes read back what was written
  a_plain_value :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && is_plain |-> s_apb_prdata == plain_value);

  // Reserved bits read zero
  a_reserved_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) read_done |->
      (word == W_STATUS -> s_apb_prdata[31:1] == 31'd0) &&
      (word == W_IRQ_STATUS -> s_apb_prdata[31:3] == 29'd0) &&
      (word == W_MAINT_CMD -> s_apb_prdata[31:6] == 26'd0) &&
      (word == W_MAINT_STATUS -> s_apb_prdata[31:2] == 30'd0) &&
      (word == W_ERR_STATUS -> s_apb_prdata[31:10] == 22'd0 && s_apb_prdata[7:4] == 4'd0) &&
      (word == W_ERR_ADDR_HI -> s_apb_prdata[31:8] == 24'd0) &&
      (word == W_ERR_COUNT -> s_apb_prdata[15:0] == 16'd0) &&
      (word == W_FLT_STATUS -> s_apb_prdata[31:9] == 23'd0 && s_apb_prdata[7:4] == 4'd0) &&
      (word == W_FLT_CLEAR -> s_apb_prdata == 32'd0) &&
      (word == W_FLT_DROP_LO -> s_apb_prdata[5:0] == 6'd0) &&
      (word == W_FLT_DROP_HI -> s_apb_prdata[31:8] == 24'd0) &&
      (is_flt_line && !word[0] -> s_apb_prdata[5:0] == 6'd0) &&
      (is_flt_line && word[0] -> s_apb_prdata[31:8] == 24'd0));

  // The interrupt is the registered OR of the enabled causes, so a read of IRQ_STATUS, which
  // returns the value of the setup phase, shows it in the access phase
  a_irq_status :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      $past(rst_n) && read_done && word == W_IRQ_STATUS |->
      irq == |(s_apb_prdata[2:0] & $past(irq_enable_reg)));

  a_irq_enabled :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      $past(rst_n) && irq |-> $past(irq_enable_reg) != 3'd0);

  // Causes stay set until software clears them, so irq falls only after a write to either
  wire irq_write = write_done && (word == W_IRQ_STATUS || word == W_IRQ_ENABLE);

  a_irq_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      $past(rst_n) && irq && !$past(irq_write) |=> irq);

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // Cover reads and writes of every kind of address
  c_read_mapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) read_done && mapped);
  c_read_unmapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) read_done && !mapped);
  c_write_gmask :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) write_done && is_gmask);
  c_write_gmask_empty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      write_done && is_gmask && s_apb_pstrb[0] && s_apb_pwdata[GROUPS-1:0] == '0);
  c_write_gmask_lane_off :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      write_done && is_gmask && !s_apb_pstrb[0]);
  c_write_const :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) write_done && is_const);
  c_write_unmapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) write_done && !mapped);
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_apb_psel);
  c_cmd_refused :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) cmd_write && s_apb_pslverr);
  c_irq :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) irq);
  c_irq_read :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      read_done && word == W_IRQ_STATUS && irq);

endmodule
