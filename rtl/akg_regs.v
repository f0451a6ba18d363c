// Register block
`include "akg_defs.vh"

module akg_regs #(
    parameter WAYS     = 16,
    parameter SETS     = 2048,
    parameter MSHRS    = 32,
    parameter WBUFS    = 16,
    parameter PARTS    = 4,
    parameter GROUPS   = WAYS / 4,
    parameter SET_W    = $clog2(SETS),
    parameter WAY_W    = $clog2(WAYS),
    parameter MSHR_W   = $clog2(MSHRS),
    parameter ERR_SRCS = 12,
    parameter FLT_ROWS = 4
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
    output wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire [ERR_SRCS-1:0] err_valid,
    input wire [ERR_SRCS*`AKG_ERR_W-1:0] err_code,
    input wire [ERR_SRCS*`AKG_ADDR_W-1:0] err_addr,
    input wire tp_evt_valid,
    input wire [`AKG_PART_W-1:0] tp_evt_part,
    input wire tp_evt_hit,
    input wire tp_evt_evict,
    input wire tp_evt_wback,
    output wire rg_mt_valid,
    output wire [1:0] rg_mt_op,
    output wire [SET_W-1:0] rg_mt_set,
    output wire [WAYS-1:0] rg_mt_ways,
    output wire rg_mt_range,
    output wire [`AKG_LINE_W-1:0] rg_mt_lo,
    output wire [`AKG_LINE_W-1:0] rg_mt_hi,
    output wire rg_mt_wb_claim,
    input wire tp_mt_ready,
    input wire tp_mt_done_valid,
    input wire tp_mt_done_acted,
    input wire tp_mt_done_wback,
    input wire tp_mt_done_more,
    input wire tp_mt_done_wait_wb,
    input wire [WAY_W-1:0] tp_mt_done_way,
    input wire [MSHRS-1:0] tp_mt_done_ms,
    input wire tp_fill_cmt_valid,
    input wire [MSHR_W-1:0] tp_fill_cmt_idx,
    input wire [WBUFS-1:0] wb_busy,
    input wire [WBUFS-1:0] wb_free_pulse,
    input wire wb_fail_valid,
    input wire [FLT_ROWS-1:0] tp_flt_valid,
    input wire [FLT_ROWS*`AKG_LINE_W-1:0] tp_flt_line,
    input wire tp_flt_ovf,
    input wire [`AKG_LINE_W-1:0] tp_flt_drop_line,
    output wire [FLT_ROWS-1:0] rg_flt_clear,
    output wire rg_flt_ovf_clear,
    output wire rg_scrub_enable,
    output wire [`AKG_SCRUB_INTERVAL_W-1:0] rg_scrub_interval
);

  // Word offsets
  localparam [9:0] WORD_ID = 10'h000;
  localparam [9:0] WORD_VERSION = 10'h001;
  localparam [9:0] WORD_BUILD0 = 10'h002;
  localparam [9:0] WORD_BUILD1 = 10'h003;
  localparam [9:0] WORD_STATUS = 10'h004;
  localparam [9:0] WORD_IRQ_STATUS = 10'h005;
  localparam [9:0] WORD_IRQ_ENABLE = 10'h006;
  localparam [9:0] WORD_MAINT_CMD = 10'h008;
  localparam [9:0] WORD_MAINT_STATUS = 10'h009;
  localparam [9:0] WORD_MAINT_BASE_LO = 10'h00A;
  localparam [9:0] WORD_MAINT_BASE_HI = 10'h00B;
  localparam [9:0] WORD_MAINT_LINES = 10'h00C;
  localparam [9:0] WORD_MAINT_SETWAY = 10'h00D;
  localparam [9:0] WORD_SCRUB_CTRL = 10'h00E;
  localparam [9:0] WORD_ERR_STATUS = 10'h010;
  localparam [9:0] WORD_ERR_ADDR_LO = 10'h011;
  localparam [9:0] WORD_ERR_ADDR_HI = 10'h012;
  localparam [9:0] WORD_ERR_COUNT = 10'h018;
  localparam [9:0] WORD_GMASK = 10'h020;
  localparam [9:0] WORD_FLT_STATUS = 10'h030;
  localparam [9:0] WORD_FLT_CLEAR = 10'h031;
  localparam [9:0] WORD_FLT_DROP_LO = 10'h032;
  localparam [9:0] WORD_FLT_DROP_HI = 10'h033;
  localparam [9:0] WORD_FLT_LINE = 10'h034;
  localparam [9:0] WORD_COUNTER = 10'h040;

  // Fixed values
  localparam [31:0] ID_VALUE = 32'h414B_4753;
  localparam [7:0] VERSION_MAJOR = 8'd0;
  localparam [7:0] VERSION_MINOR = 8'd3;
  localparam [7:0] WAYS_VALUE = WAYS[7:0];
  localparam [7:0] SET_BITS_VALUE = SET_W[7:0];
  localparam [7:0] PARTS_VALUE = PARTS[7:0];
  localparam [7:0] MSHRS_VALUE = MSHRS[7:0];
  localparam [7:0] WBUFS_VALUE = WBUFS[7:0];
  localparam [2:0] PART_LIMIT = PARTS[2:0];
  localparam [GROUPS-1:0] ALL_GROUPS = {GROUPS{1'b1}};
  localparam integer COUNT_WORDS = 8;
  localparam integer SCRUB_W = `AKG_SCRUB_INTERVAL_W;
  localparam [SCRUB_W-1:0] SCRUB_INTERVAL_RESET = `AKG_SCRUB_INTERVAL_MIN;
  localparam [0:0] SCRUB_ENABLE_RESET = 1'b1;

  // Interrupt causes
  localparam integer IRQ_ERROR = 0;
  localparam integer IRQ_MAINT_DONE = 1;
  localparam integer IRQ_FLT = 2;
  localparam integer IRQ_W = 3;

  // Command fields and scopes
  localparam integer CMD_W = 6;
  localparam [1:0] SCOPE_SETWAY = 2'd1;
  localparam [1:0] SCOPE_RESERVED = 2'd3;
  localparam [15:0] SET_LIMIT = SETS[15:0];
  localparam [7:0] WAY_LIMIT = WAYS[7:0];

  // Copy the reset
  // The register file, the error log, the counters and the engine take their reset from this
  // register, because the port's input delay and fan-out left too little of the cycle for the
  // read data. irq is held low while the copy is low, so it falls at the first reset edge.
  reg reset_n_reg;

  always @(posedge clk) reset_n_reg <= rst_n;

  wire [9:0] word = s_apb_paddr[11:2];
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write_access = access && s_apb_pwrite;

  // Decode the word
  wire fixed_word = word <= WORD_STATUS;
  wire irq_word = word == WORD_IRQ_STATUS || word == WORD_IRQ_ENABLE;
  wire maint_word = word >= WORD_MAINT_CMD && word <= WORD_MAINT_SETWAY;
  wire scrub_word = word == WORD_SCRUB_CTRL;
  wire err_word = word >= WORD_ERR_STATUS && word <= WORD_ERR_ADDR_HI;
  wire err_count_word = word[9:3] == WORD_ERR_COUNT[9:3];
  wire gmask_word = word[9:2] == WORD_GMASK[9:2] && {1'b0, word[1:0]} < PART_LIMIT;
  wire flt_word = word[9:4] == WORD_FLT_STATUS[9:4] && word[3:0] < 4'd12;
  wire counter_word = word[9:6] == WORD_COUNTER[9:6] && {1'b0, word[5:2]} < {2'b0, PART_LIMIT};
  wire mapped = fixed_word || irq_word || maint_word || scrub_word || err_word || err_count_word ||
      gmask_word || flt_word || counter_word;

  reg [GROUPS-1:0] gmask_reg[0:PARTS-1];
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [CMD_W-1:0] maint_cmd_reg;
  reg maint_done_reg;
  reg [`AKG_LINE_W-1:0] maint_base_reg;
  reg [31:0] maint_lines_reg;
  reg [23:0] maint_setway_reg;
  reg maint_accept_reg;
  reg err_clear_reg;
  reg scrub_enable_reg;
  reg [SCRUB_W-1:0] scrub_interval_reg;
  reg [FLT_ROWS-1:0] flt_clear_reg;
  reg flt_ovf_clear_reg;
  reg flt_event_reg;
  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg ready_reg;

  wire err_event;
  wire err_valid_bit;
  wire err_overflow;
  wire [`AKG_ERR_W-1:0] err_class;
  wire [`AKG_ADDR_W-1:0] err_addr_first;
  wire [COUNT_WORDS*32-1:0] err_counts;
  wire [PARTS*4*32-1:0] counter_values;
  wire maint_busy;
  wire maint_done;
  wire maint_wback;
  wire [`AKG_PART_W-1:0] maint_part;

  // Keep the lanes whose strobe is high
  function [31:0] merge_lanes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1)
      merge_lanes[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

  // Select read data
  // Each region is read with its own index select and the regions are ORed under their decodes.
  // A single case with priority loops put the counters behind a chain of compares on the port's
  // address, which took the whole cycle left after the input delay.
  localparam integer COUNTER_INDEX_W = $clog2(PARTS * 4);
  localparam integer FLT_ROW_W = $clog2(FLT_ROWS);

  integer p;
  reg [31:0] low_data;
  reg [31:0] flt_data;
  reg [GROUPS-1:0] gmask_data;
  wire [2:0] flt_offset = word[3:1] - WORD_FLT_LINE[3:1];
  wire [FLT_ROW_W-1:0] flt_row = flt_offset[FLT_ROW_W-1:0];
  wire flt_line_word = flt_word && word[3:1] >= WORD_FLT_LINE[3:1] && flt_offset < FLT_ROWS;
  wire [`AKG_LINE_W-1:0] flt_line = tp_flt_line[flt_row*`AKG_LINE_W+:`AKG_LINE_W];
  wire [31:0] counter_data = counter_values[word[COUNTER_INDEX_W-1:0]*32+:32];
  wire [31:0] err_count_data = err_counts[word[2:0]*32+:32];

  always @* begin
    low_data = 32'd0;
    case (word[4:0])
      WORD_ID[4:0]: low_data = ID_VALUE;
      WORD_VERSION[4:0]: low_data = {16'd0, VERSION_MAJOR, VERSION_MINOR};
      WORD_BUILD0[4:0]: low_data = {8'd0, PARTS_VALUE, SET_BITS_VALUE, WAYS_VALUE};
      WORD_BUILD1[4:0]: low_data = {16'd0, WBUFS_VALUE, MSHRS_VALUE};
      WORD_STATUS[4:0]: low_data = {31'd0, init_done};
      WORD_IRQ_STATUS[4:0]: low_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      WORD_IRQ_ENABLE[4:0]: low_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      WORD_MAINT_CMD[4:0]: low_data = {{(32 - CMD_W) {1'b0}}, maint_cmd_reg};
      WORD_MAINT_STATUS[4:0]: low_data = {30'd0, maint_done_reg, maint_busy};
      WORD_MAINT_BASE_LO[4:0]: low_data = {maint_base_reg[25:0], 6'd0};
      WORD_MAINT_BASE_HI[4:0]: low_data = {24'd0, maint_base_reg[33:26]};
      WORD_MAINT_LINES[4:0]: low_data = maint_lines_reg;
      WORD_MAINT_SETWAY[4:0]: low_data = {8'd0, maint_setway_reg};
      WORD_SCRUB_CTRL[4:0]: low_data = {scrub_interval_reg, 7'd0, scrub_enable_reg};
      WORD_ERR_STATUS[4:0]: low_data = {22'd0, err_overflow, err_valid_bit, 4'd0, err_class};
      WORD_ERR_ADDR_LO[4:0]: low_data = err_addr_first[31:0];
      WORD_ERR_ADDR_HI[4:0]: low_data = {24'd0, err_addr_first[39:32]};
      default: if (word[4:3] == WORD_ERR_COUNT[4:3]) low_data = err_count_data;
    endcase
  end

  always @* begin
    flt_data = 32'd0;
    case (word[3:0])
      WORD_FLT_STATUS[3:0]:
      flt_data = {23'd0, tp_flt_ovf, {(8 - FLT_ROWS) {1'b0}}, tp_flt_valid};
      WORD_FLT_DROP_LO[3:0]: flt_data = tp_flt_ovf ? {tp_flt_drop_line[25:0], 6'd0} : 32'd0;
      WORD_FLT_DROP_HI[3:0]: flt_data = tp_flt_ovf ? {24'd0, tp_flt_drop_line[33:26]} : 32'd0;
      default:
      if (flt_line_word && tp_flt_valid[flt_row])
        flt_data = word[0] ? {24'd0, flt_line[26+:8]} : {flt_line[25:0], 6'd0};
    endcase
  end

  always @* begin
    gmask_data = gmask_reg[0];
    for (p = 1; p < PARTS; p = p + 1) if (word[1:0] == p[1:0]) gmask_data = gmask_reg[p];
  end

  wire [31:0] read_data = ({32{word[9:5] == 5'd0}} & low_data) |
      ({32{gmask_word}} & {{(32 - GROUPS) {1'b0}}, gmask_data}) |
      ({32{word[9:4] == WORD_FLT_STATUS[9:4]}} & flt_data) | ({32{counter_word}} & counter_data);

  // Read the reset values while the copy is low
  // After a reset of one edge, a setup phase in the first cycle comes before the registers behind
  // the copy have reset, so their reset values are returned instead of their contents.
  wire own_word = !fixed_word && word[9:4] != WORD_FLT_STATUS[9:4];
  wire [31:0] reset_data = ({32{gmask_word}} & {{(32 - GROUPS) {1'b0}}, ALL_GROUPS}) |
      ({32{scrub_word}} & {SCRUB_INTERVAL_RESET, 7'd0, SCRUB_ENABLE_RESET});
  wire [31:0] read_value = reset_n_reg || !own_word ? read_data : reset_data;

  // Check a command in the setup phase
  // While the copy is low the engine and MAINT_SETWAY are judged at their reset values.
  wire [CMD_W-1:0] cmd_value = s_apb_pwdata[CMD_W-1:0];
  wire [1:0] cmd_scope = cmd_value[3:2];
  wire [`AKG_PART_W-1:0] cmd_part = cmd_value[5:4];
  wire cmd_outside = maint_setway_reg[15:0] >= SET_LIMIT || maint_setway_reg[23:16] >= WAY_LIMIT;
  wire cmd_reject = (reset_n_reg && (maint_busy || (cmd_scope == SCOPE_SETWAY && cmd_outside))) ||
      cmd_scope == SCOPE_RESERVED || {1'b0, cmd_part} >= PART_LIMIT;
  wire cmd_write = setup && s_apb_pwrite && word == WORD_MAINT_CMD && s_apb_pstrb[0];

  // Register the response in the setup phase
  // These registers and the access-phase pulses below keep the port's own reset, so a setup phase
  // in the first cycle after reset is taken. The read data needs no reset, since PRDATA counts only
  // in an access phase.
  always @(posedge clk) begin
    if (!rst_n) pslverr_reg <= 1'b0;
    else if (setup) pslverr_reg <= !mapped || (cmd_write && cmd_reject);
  end

  always @(posedge clk) begin
    if (setup) prdata_reg <= s_apb_pwrite ? 32'd0 : read_value;
  end

  // Time the accepted command and the table and log clears to the access phase
  // The log clear and the command start act in the cycle after the setup phase without looking
  // at PENABLE, because the access phase always follows and the registers they load are too wide
  // to wait for a port.
  always @(posedge clk) begin
    if (!rst_n) begin
      maint_accept_reg <= 1'b0;
      err_clear_reg <= 1'b0;
      flt_clear_reg <= {FLT_ROWS{1'b0}};
      flt_ovf_clear_reg <= 1'b0;
    end else begin
      maint_accept_reg <= cmd_write && !cmd_reject;
      err_clear_reg <= setup && s_apb_pwrite && word == WORD_ERR_STATUS && s_apb_pstrb[1] &&
          s_apb_pwdata[8];
      flt_clear_reg <= setup && s_apb_pwrite && word == WORD_FLT_CLEAR && s_apb_pstrb[0] ?
          s_apb_pwdata[FLT_ROWS-1:0] : {FLT_ROWS{1'b0}};
      flt_ovf_clear_reg <= setup && s_apb_pwrite && word == WORD_FLT_CLEAR && s_apb_pstrb[1] &&
          s_apb_pwdata[8];
    end
  end

  wire maint_start = maint_accept_reg;

  // Write the group masks
  genvar gp;
  generate
    for (gp = 0; gp < PARTS; gp = gp + 1) begin : g_part
      wire write_mask = write_access && s_apb_pstrb[0] && gmask_word && word[1:0] == gp;

      always @(posedge clk) begin
        if (!reset_n_reg) gmask_reg[gp] <= ALL_GROUPS;
        else if (write_mask) gmask_reg[gp] <= s_apb_pwdata[GROUPS-1:0];
      end

      assign rg_gmask[gp*GROUPS+:GROUPS] = gmask_reg[gp];
    end
  endgenerate

  // Write the maintenance registers
  wire [31:0] base_low_next = merge_lanes({maint_base_reg[25:0], 6'd0}, s_apb_pwdata, s_apb_pstrb);
  wire [31:0] setway_next = merge_lanes({8'd0, maint_setway_reg}, s_apb_pwdata, s_apb_pstrb);

  always @(posedge clk) begin
    if (!reset_n_reg) begin
      maint_cmd_reg <= {CMD_W{1'b0}};
      maint_base_reg <= {`AKG_LINE_W{1'b0}};
      maint_lines_reg <= 32'd0;
      maint_setway_reg <= 24'd0;
    end else if (write_access) begin
      if (maint_start) maint_cmd_reg <= cmd_value;
      if (word == WORD_MAINT_BASE_LO) maint_base_reg[25:0] <= base_low_next[31:6];
      if (word == WORD_MAINT_BASE_HI && s_apb_pstrb[0]) maint_base_reg[33:26] <= s_apb_pwdata[7:0];
      if (word == WORD_MAINT_LINES)
        maint_lines_reg <= merge_lanes(maint_lines_reg, s_apb_pwdata, s_apb_pstrb);
      if (word == WORD_MAINT_SETWAY) maint_setway_reg <= setway_next[23:0];
    end
  end

  // Write the scrubber control
  wire [31:0] scrub_next = merge_lanes({scrub_interval_reg, 7'd0, scrub_enable_reg}, s_apb_pwdata,
                                       s_apb_pstrb);

  always @(posedge clk) begin
    if (!reset_n_reg) begin
      scrub_enable_reg   <= SCRUB_ENABLE_RESET;
      scrub_interval_reg <= SCRUB_INTERVAL_RESET;
    end else if (write_access && scrub_word) begin
      scrub_enable_reg   <= scrub_next[0];
      scrub_interval_reg <= scrub_next[31:32-SCRUB_W];
    end
  end

  assign rg_scrub_enable   = scrub_enable_reg;
  assign rg_scrub_interval = scrub_interval_reg;

  // Set DONE on completion, ahead of a clear in the same cycle
  wire done_clear = write_access && word == WORD_MAINT_STATUS && s_apb_pstrb[0] &&
      s_apb_pwdata[1];

  always @(posedge clk) begin
    if (!reset_n_reg) maint_done_reg <= 1'b0;
    else if (maint_done) maint_done_reg <= 1'b1;
    else if (done_clear) maint_done_reg <= 1'b0;
  end

  // Collect the interrupt causes
  wire irq_write = write_access && s_apb_pstrb[0];
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_ERROR] = err_event;
  assign irq_set[IRQ_MAINT_DONE] = maint_done;
  assign irq_set[IRQ_FLT] = flt_event_reg;

  always @(posedge clk) begin
    if (!reset_n_reg) begin
      flt_event_reg <= 1'b0;
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      flt_event_reg <= wb_fail_valid;
      if (irq_write && word == WORD_IRQ_STATUS)
        irq_status_reg <= (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_set;
      else irq_status_reg <= irq_status_reg | irq_set;
      if (irq_write && word == WORD_IRQ_ENABLE) irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Error log
  wire [COUNT_WORDS-1:0] err_count_clear;
  genvar gk;
  generate
    for (gk = 0; gk < COUNT_WORDS; gk = gk + 1) begin : g_err_count
      assign err_count_clear[gk] = write_access && word == WORD_ERR_COUNT + gk;
    end
  endgenerate

  akg_regs_errlog #(
      .SOURCES(ERR_SRCS),
      .COUNT_WORDS(COUNT_WORDS)
  ) u_errlog (
      .clk(clk),
      .rst_n(reset_n_reg),
      .err_valid(err_valid),
      .err_code(err_code),
      .err_addr(err_addr),
      .status_clear(err_clear_reg),
      .count_clear(err_count_clear),
      .event_seen(err_event),
      .status_valid(err_valid_bit),
      .status_overflow(err_overflow),
      .status_class(err_class),
      .status_addr(err_addr_first),
      .count_words(err_counts)
  );

  // Partition counters
  wire [PARTS*4-1:0] counter_clear;
  generate
    for (gk = 0; gk < PARTS * 4; gk = gk + 1) begin : g_counter
      assign counter_clear[gk] = write_access && counter_word && word[5:0] == gk;
    end
  endgenerate

  akg_regs_counters #(
      .PARTS(PARTS)
  ) u_counters (
      .clk(clk),
      .rst_n(reset_n_reg),
      .tp_evt_valid(tp_evt_valid),
      .tp_evt_part(tp_evt_part),
      .tp_evt_hit(tp_evt_hit),
      .tp_evt_evict(tp_evt_evict),
      .tp_evt_wback(tp_evt_wback),
      .maint_wback(maint_wback),
      .maint_part(maint_part),
      .count_clear(counter_clear),
      .count_values(counter_values)
  );

  // Maintenance engine
  akg_maint #(
      .WAYS(WAYS),
      .SETS(SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) u_maint (
      .clk(clk),
      .rst_n(reset_n_reg),
      .init_done(init_done),
      .start(maint_start),
      .start_op(cmd_value[1:0]),
      .start_scope(cmd_scope),
      .start_part(cmd_part),
      .start_base(maint_base_reg),
      .start_lines(maint_lines_reg),
      .start_set(maint_setway_reg[SET_W-1:0]),
      .start_way(maint_setway_reg[16+:WAY_W]),
      .rg_gmask(rg_gmask),
      .busy(maint_busy),
      .done(maint_done),
      .maint_wback(maint_wback),
      .maint_part(maint_part),
      .rg_mt_valid(rg_mt_valid),
      .rg_mt_op(rg_mt_op),
      .rg_mt_set(rg_mt_set),
      .rg_mt_ways(rg_mt_ways),
      .rg_mt_range(rg_mt_range),
      .rg_mt_lo(rg_mt_lo),
      .rg_mt_hi(rg_mt_hi),
      .rg_mt_wb_claim(rg_mt_wb_claim),
      .tp_mt_ready(tp_mt_ready),
      .tp_mt_done_valid(tp_mt_done_valid),
      .tp_mt_done_acted(tp_mt_done_acted),
      .tp_mt_done_wback(tp_mt_done_wback),
      .tp_mt_done_more(tp_mt_done_more),
      .tp_mt_done_wait_wb(tp_mt_done_wait_wb),
      .tp_mt_done_way(tp_mt_done_way),
      .tp_mt_done_ms(tp_mt_done_ms),
      .tp_fill_cmt_valid(tp_fill_cmt_valid),
      .tp_fill_cmt_idx(tp_fill_cmt_idx),
      .wb_busy(wb_busy),
      .wb_free_pulse(wb_free_pulse)
  );

  // Hold PREADY low while the block is in reset
  always @(posedge clk) begin
    if (!rst_n) ready_reg <= 1'b0;
    else ready_reg <= 1'b1;
  end

  assign s_apb_pready = ready_reg;
  assign s_apb_prdata = prdata_reg;
  assign s_apb_pslverr = access && ready_reg && pslverr_reg;
  assign irq = irq_reg && reset_n_reg;
  assign rg_flt_clear = flt_clear_reg;
  assign rg_flt_ovf_clear = flt_ovf_clear_reg;

  // Protection attributes, the two low address bits and the lanes beyond each field are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    s_apb_pprot, s_apb_paddr[1:0], base_low_next[5:0], setway_next[31:24], scrub_next[7:1]
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
