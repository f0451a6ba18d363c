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

  // Decode the register map
  wire [9:0] word = s_apb_paddr[11:2];
  wire is_gmask = word >= 10'h020 && word < 10'h020 + PARTS;
  wire is_const = word <= 10'h003;
  wire mapped = is_const || word == 10'h004 || is_gmask;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  reg [31:0] const_value;

  always @* begin
    case (word)
      10'h000: const_value = 32'h414b_4753;
      10'h001: const_value = 32'h0000_0001;
      10'h002: const_value = BUILD0;
      default: const_value = BUILD1;
    endcase
  end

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

  // Error exactly for unmapped addresses
  a_slverr :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) done |-> s_apb_pslverr == !mapped);

  // Unmapped reads return zero
  a_unmapped_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && !s_apb_pwrite && !mapped |-> s_apb_prdata == 32'd0);

  // Fixed registers read their build values
  a_const_value :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && !s_apb_pwrite && is_const |-> s_apb_prdata == const_value);

  a_status_reserved :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && !s_apb_pwrite && word == 10'h004 |-> s_apb_prdata[31:1] == 31'd0);

  a_gmask_reserved :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && !s_apb_pwrite && is_gmask |-> (s_apb_prdata >> GROUPS) == 32'd0);

  // Interrupt held low
  a_irq_low :
  assert property (@(posedge clk) rst_n |-> !irq);

  // Cover reads and writes of every kind of address
  c_read_mapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) done && !s_apb_pwrite && mapped);
  c_read_unmapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) done && !s_apb_pwrite && !mapped);
  c_write_gmask :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) done && s_apb_pwrite && is_gmask);
  c_write_gmask_empty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && s_apb_pwrite && is_gmask && s_apb_pstrb[0] && s_apb_pwdata[GROUPS-1:0] == '0);
  c_write_gmask_lane_off :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      done && s_apb_pwrite && is_gmask && !s_apb_pstrb[0]);
  c_write_const :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) done && s_apb_pwrite && is_const);
  c_write_unmapped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) done && s_apb_pwrite && !mapped);
  c_access_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_apb_psel);

endmodule
