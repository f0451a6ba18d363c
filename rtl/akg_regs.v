// Register block
`include "akg_defs.vh"

module akg_regs #(
    parameter WAYS   = 16,
    parameter SETS   = 2048,
    parameter MSHRS  = 32,
    parameter WBUFS  = 16,
    parameter PARTS  = 4,
    parameter GROUPS = WAYS / 4
) (
    input wire clk,
    input wire rst_n,
    input wire [11:0] s_apb_paddr,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pwrite,
    input wire [31:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire s_apb_pslverr,
    output wire irq,
    input wire init_done,
    input wire fe_err_valid,
    input wire [`AKG_ERR_W-1:0] fe_err_code,
    input wire [`AKG_ADDR_W-1:0] fe_err_addr,
    output wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire tp_evt_valid,
    input wire [`AKG_EVT_W-1:0] tp_evt_kind,
    input wire [`AKG_PART_W-1:0] tp_evt_part,
    input wire tp_err_valid,
    input wire [`AKG_ERR_W-1:0] tp_err_code,
    input wire [`AKG_ADDR_W-1:0] tp_err_addr,
    input wire dt_err_valid,
    input wire [`AKG_ERR_W-1:0] dt_err_code,
    input wire [`AKG_ADDR_W-1:0] dt_err_addr,
    input wire wb_err_valid,
    input wire [`AKG_ERR_W-1:0] wb_err_code,
    input wire [`AKG_ADDR_W-1:0] wb_err_addr
);

  // Word offsets
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_VERSION = 10'h001;
  localparam [9:0] WORD_BUILD0 = 10'h002;
  localparam [9:0] WORD_BUILD1 = 10'h003;
  localparam [9:0] WORD_STATUS = 10'h004;
  localparam [9:0] WORD_GMASK = 10'h020;

  // Fixed values
  localparam [31:0] ID_VALUE = 32'h414B_4753;
  localparam [7:0] VERSION_MAJOR = 8'd0;
  localparam [7:0] VERSION_MINOR = 8'd1;
  localparam integer SET_BITS = $clog2(SETS);
  localparam [7:0] WAYS_VALUE = WAYS[7:0];
  localparam [7:0] SET_BITS_VALUE = SET_BITS[7:0];
  localparam [7:0] PARTS_VALUE = PARTS[7:0];
  localparam [7:0] MSHRS_VALUE = MSHRS[7:0];
  localparam [7:0] WBUFS_VALUE = WBUFS[7:0];
  localparam [2:0] PART_LIMIT = PARTS[2:0];
  localparam [GROUPS-1:0] ALL_GROUPS = {GROUPS{1'b1}};

  wire [9:0] word = s_apb_paddr[11:2];
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;

  // Decode the word
  wire gmask_word = word[9:2] == WORD_GMASK[9:2] && {1'b0, word[1:0]} < PART_LIMIT;
  wire fixed_word = word <= WORD_STATUS;
  wire mapped = fixed_word || gmask_word;

  reg [GROUPS-1:0] gmask_reg[0:PARTS-1];
  reg [31:0] prdata_reg;
  reg pslverr_reg;

  // Select read data
  reg [31:0] read_data;
  integer p;

  always @* begin
    read_data = 32'd0;
    case (word)
      WORD_ID: read_data = ID_VALUE;
      WORD_VERSION: read_data = {16'd0, VERSION_MAJOR, VERSION_MINOR};
      WORD_BUILD0: read_data = {8'd0, PARTS_VALUE, SET_BITS_VALUE, WAYS_VALUE};
      WORD_BUILD1: read_data = {16'd0, WBUFS_VALUE, MSHRS_VALUE};
      WORD_STATUS: read_data = {31'd0, init_done};
      default: begin
        for (p = 0; p < PARTS; p = p + 1)
        if (gmask_word && word[1:0] == p[1:0]) read_data[GROUPS-1:0] = gmask_reg[p];
      end
    endcase
  end

  reg ready_reg;

  // Register the response in the setup phase
  always @(posedge clk) begin
    if (!rst_n) begin
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else if (setup) begin
      prdata_reg  <= s_apb_pwrite ? 32'd0 : read_data;
      pslverr_reg <= !mapped;
    end
  end

  // Write the group masks
  genvar gp;
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
      wire write_mask = access && s_apb_pwrite && s_apb_pstrb[0] && gmask_word && word[1:0] == gp;

      always @(posedge clk) begin
        if (!rst_n) gmask_reg[gp] <= ALL_GROUPS;
        else if (write_mask) gmask_reg[gp] <= s_apb_pwdata[GROUPS-1:0];
      end

      assign rg_gmask[gp*GROUPS+:GROUPS] = gmask_reg[gp];
    end
  endgenerate

  // Hold PREADY low while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) ready_reg <= 1'b0;
    else ready_reg <= 1'b1;
  end

  assign s_apb_pready = ready_reg;
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = access && ready_reg && pslverr_reg;
  assign irq = 1'b0;

  // The error log and the counters that take these inputs are not part of
  // this release. Protection attributes and the two low address bits are
  // ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    s_apb_pprot,
    s_apb_paddr[1:0],
    s_apb_pwdata[31:GROUPS],
    s_apb_pstrb[3:1],
    fe_err_valid,
    fe_err_code,
    fe_err_addr,
    tp_evt_valid,
    tp_evt_kind,
    tp_evt_part,
    tp_err_valid,
    tp_err_code,
    tp_err_addr,
    dt_err_valid,
    dt_err_code,
    dt_err_addr,
    wb_err_valid,
    wb_err_code,
    wb_err_addr
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
