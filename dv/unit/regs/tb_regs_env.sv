// Register block test environment for one build
module tb_regs_env #(
    parameter WAYS  = 16,
    parameter SETS  = 2048,
    parameter MSHRS = 32,
    parameter WBUFS = 16,
    parameter PARTS = 4,
    parameter NAME  = "large",
    parameter SEED  = 1
) (
    input wire clk,
    output reg done,
    output integer passed,
    output integer failed
);

  localparam GROUPS = WAYS / 4;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam MSHR_W = $clog2(MSHRS);
  localparam SRCS = 12;
  localparam FLT_ROWS = 4;

  // Register map as documented
  localparam [11:0] OFF_ID = 12'h000;
  localparam [11:0] OFF_VERSION = 12'h004;
  localparam [11:0] OFF_BUILD0 = 12'h008;
  localparam [11:0] OFF_BUILD1 = 12'h00C;
  localparam [11:0] OFF_STATUS = 12'h010;
  localparam [11:0] OFF_IRQ_STATUS = 12'h014;
  localparam [11:0] OFF_IRQ_ENABLE = 12'h018;
  localparam [11:0] OFF_MAINT_CMD = 12'h020;
  localparam [11:0] OFF_MAINT_STATUS = 12'h024;
  localparam [11:0] OFF_MAINT_BASE_LO = 12'h028;
  localparam [11:0] OFF_MAINT_BASE_HI = 12'h02C;
  localparam [11:0] OFF_MAINT_LINES = 12'h030;
  localparam [11:0] OFF_MAINT_SETWAY = 12'h034;
  localparam [11:0] OFF_SCRUB_CTRL = 12'h038;
  localparam [11:0] OFF_ERR_STATUS = 12'h040;
  localparam [11:0] OFF_ERR_ADDR_LO = 12'h044;
  localparam [11:0] OFF_ERR_ADDR_HI = 12'h048;
  localparam [11:0] OFF_ERR_COUNT = 12'h060;
  localparam [11:0] OFF_GMASK = 12'h080;
  localparam [11:0] OFF_FLT_STATUS = 12'h0C0;
  localparam [11:0] OFF_FLT_CLEAR = 12'h0C4;
  localparam [11:0] OFF_FLT_DROP_LO = 12'h0C8;
  localparam [11:0] OFF_FLT_DROP_HI = 12'h0CC;
  localparam [11:0] OFF_FLT_LINE = 12'h0D0;
  localparam [11:0] OFF_COUNTER = 12'h100;
  localparam [31:0] ID_VALUE = 32'h414B_4753;
  localparam [31:0] VERSION_VALUE = 32'h0000_0003;
  localparam [31:0] SCRUB_CTRL_RESET = 32'h0000_0401;
  localparam [31:0] SCRUB_CTRL_BITS = 32'hFFFF_FF01;

  // Interrupt causes
  localparam IRQ_ERROR = 0;
  localparam IRQ_MAINT_DONE = 1;
  localparam IRQ_FLT = 2;

  // Counter kinds
  localparam HIT = 0;
  localparam MISS = 1;
  localparam EVICT = 2;
  localparam WBACK = 3;

  // Pipeline depth from a port event to the count that the same-cycle clear keeps
  localparam CNT_KEEP = 2;
  localparam ERR_KEEP = 2;

  reg rst_n;
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;
  reg init_done;
  wire [PARTS*GROUPS-1:0] gmask;
  wire scrub_enable;
  wire [23:0] scrub_interval;
  reg [SRCS-1:0] err_valid;
  reg [SRCS*4-1:0] err_code;
  reg [SRCS*40-1:0] err_addr;
  reg evt_valid;
  reg [1:0] evt_part;
  reg evt_hit;
  reg evt_evict;
  reg evt_wback;
  wire mt_valid;
  wire [1:0] mt_op;
  wire [SET_W-1:0] mt_set;
  wire [WAYS-1:0] mt_ways;
  wire mt_range;
  wire [33:0] mt_lo;
  wire [33:0] mt_hi;
  wire mt_wb_claim;
  reg mt_ready;
  reg mt_done_valid;
  reg mt_done_acted;
  reg mt_done_wback;
  reg mt_done_more;
  reg mt_done_wait_wb;
  reg [WAY_W-1:0] mt_done_way;
  reg [MSHRS-1:0] mt_done_ms;
  reg fill_cmt_valid;
  reg [MSHR_W-1:0] fill_cmt_idx;
  reg [WBUFS-1:0] wb_busy;
  reg [WBUFS-1:0] wb_free_pulse;
  reg wb_fail_valid;
  reg [FLT_ROWS-1:0] flt_valid;
  reg [FLT_ROWS*34-1:0] flt_line;
  reg flt_ovf;
  reg [33:0] flt_drop_line;
  wire [FLT_ROWS-1:0] flt_clear;
  wire flt_ovf_clear;

  akg_regs #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS),
      .ERR_SRCS(SRCS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .init_done(init_done),
      .rg_gmask(gmask),
      .err_valid(err_valid),
      .err_code(err_code),
      .err_addr(err_addr),
      .tp_evt_valid(evt_valid),
      .tp_evt_part(evt_part),
      .tp_evt_hit(evt_hit),
      .tp_evt_evict(evt_evict),
      .tp_evt_wback(evt_wback),
      .rg_mt_valid(mt_valid),
      .rg_mt_op(mt_op),
      .rg_mt_set(mt_set),
      .rg_mt_ways(mt_ways),
      .rg_mt_range(mt_range),
      .rg_mt_lo(mt_lo),
      .rg_mt_hi(mt_hi),
      .rg_mt_wb_claim(mt_wb_claim),
      .tp_mt_ready(mt_ready),
      .tp_mt_done_valid(mt_done_valid),
      .tp_mt_done_acted(mt_done_acted),
      .tp_mt_done_wback(mt_done_wback),
      .tp_mt_done_more(mt_done_more),
      .tp_mt_done_wait_wb(mt_done_wait_wb),
      .tp_mt_done_way(mt_done_way),
      .tp_mt_done_ms(mt_done_ms),
      .tp_fill_cmt_valid(fill_cmt_valid),
      .tp_fill_cmt_idx(fill_cmt_idx),
      .wb_busy(wb_busy),
      .wb_free_pulse(wb_free_pulse),
      .wb_fail_valid(wb_fail_valid),
      .tp_flt_valid(flt_valid),
      .tp_flt_line(flt_line),
      .tp_flt_ovf(flt_ovf),
      .tp_flt_drop_line(flt_drop_line),
      .rg_flt_clear(flt_clear),
      .rg_flt_ovf_clear(flt_ovf_clear),
      .rg_scrub_enable(scrub_enable),
      .rg_scrub_interval(scrub_interval)
  );

  // Port rules of the register map
  akg_apb_port_chk #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
  ) u_port_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  // Register models
  bit [31:0] mask_model[4];
  bit [2:0] irq_enable_model;
  bit [5:0] maint_cmd_model;
  bit [31:0] base_lo_model;
  bit [31:0] base_hi_model;
  bit [31:0] lines_model;
  bit [31:0] setway_model;
  bit [31:0] scrub_model;
  bit [15:0] err_count_model[16];
  bit err_valid_model;
  bit err_overflow_model;
  bit [3:0] err_class_model;
  bit [39:0] err_addr_model;
  bit [31:0] counter_model[4][4];
  int errors;
  int unsigned cyc;
  int unsigned access_cyc;

  always @(posedge clk) cyc <= cyc + 1;

  `include "tb_regs_maint.svh"
  `include "tb_regs_events.svh"

  task automatic note_fail(string what);
    errors++;
    if (errors <= 10) $error("[%s] %s (cycle %0d)", NAME, what, cyc);
  endtask

  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] new_value, bit [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old_value[8*b+:8] = new_value[8*b+:8];
    return old_value;
  endfunction

  function automatic bit is_mapped(bit [11:0] addr);
    bit [11:0] a;
    a = addr & 12'hFFC;
    if (a <= OFF_IRQ_ENABLE) return 1;
    if (a >= OFF_MAINT_CMD && a <= OFF_SCRUB_CTRL) return 1;
    if (a >= OFF_ERR_STATUS && a <= OFF_ERR_ADDR_HI) return 1;
    if (a >= OFF_ERR_COUNT && a < OFF_ERR_COUNT + 32) return 1;
    if (a >= OFF_GMASK && a < OFF_GMASK + 4 * PARTS) return 1;
    if (a >= OFF_FLT_STATUS && a < OFF_FLT_LINE + 8 * FLT_ROWS) return 1;
    if (a >= OFF_COUNTER && a < OFF_COUNTER + 16 * PARTS) return 1;
    return 0;
  endfunction

  function automatic bit [31:0] flt_expected(bit [11:0] a);
    int i;
    if (a == OFF_FLT_STATUS) return {23'd0, flt_ovf, 4'd0, flt_valid};
    if (a == OFF_FLT_DROP_LO) return flt_ovf ? {flt_drop_line[25:0], 6'd0} : 0;
    if (a == OFF_FLT_DROP_HI) return flt_ovf ? {24'd0, flt_drop_line[33:26]} : 0;
    if (a < OFF_FLT_LINE) return 0;
    i = (a - OFF_FLT_LINE) / 8;
    if (!flt_valid[i]) return 0;
    if (a[2]) return {24'd0, flt_line[i*34+26+:8]};
    return {flt_line[i*34+:26], 6'd0};
  endfunction

  function automatic bit [31:0] expected(bit [11:0] addr);
    bit [11:0] a;
    a = addr & 12'hFFC;
    case (a)
      OFF_ID: return ID_VALUE;
      OFF_VERSION: return VERSION_VALUE;
      OFF_BUILD0: return {8'd0, 8'(PARTS), 8'($clog2(SETS)), 8'(WAYS)};
      OFF_BUILD1: return {16'd0, 8'(WBUFS), 8'(MSHRS)};
      OFF_STATUS: return {31'd0, init_done};
      OFF_IRQ_STATUS: return {29'd0, irq_status_model};
      OFF_IRQ_ENABLE: return {29'd0, irq_enable_model};
      OFF_MAINT_CMD: return {26'd0, maint_cmd_model};
      OFF_MAINT_STATUS: return {30'd0, maint_done_model, command_busy};
      OFF_MAINT_BASE_LO: return base_lo_model;
      OFF_MAINT_BASE_HI: return base_hi_model;
      OFF_MAINT_LINES: return lines_model;
      OFF_MAINT_SETWAY: return setway_model;
      OFF_SCRUB_CTRL: return scrub_model;
      OFF_ERR_STATUS:
      return {22'd0, err_overflow_model, err_valid_model, 4'd0, err_class_model};
      OFF_ERR_ADDR_LO: return err_addr_model[31:0];
      OFF_ERR_ADDR_HI: return {24'd0, err_addr_model[39:32]};
      default: begin
        if (!is_mapped(a)) return 0;
        if (a >= OFF_COUNTER) return counter_model[(a-OFF_COUNTER)>>4][a[3:2]];
        if (a >= OFF_FLT_STATUS) return flt_expected(a);
        if (a >= OFF_GMASK) return mask_model[(a-OFF_GMASK)>>2];
        return {err_count_model[2*a[4:2]+1], a[4:2] == 0 ? 16'd0 : err_count_model[2*a[4:2]]};
      end
    endcase
  endfunction

  task automatic idle();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = $urandom;
    pwdata = $urandom;
    pstrb = $urandom;
    pprot = $urandom;
  endtask

  // One APB transfer, setup then access, optionally followed by idle cycles
  task automatic transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                          output bit [31:0] rdata, output bit err, input bit gap = 1);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = $urandom;
    @(negedge clk);
    penable = 1;
    access_cyc = cyc;
    #1;
    if (pready !== 1'b1) note_fail("PREADY low in the access phase");
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    if (gap && $urandom % 2) begin
      idle();
      repeat ($urandom % 3) @(negedge clk);
    end else begin
      psel = 0;
      penable = 0;
    end
  endtask

  task automatic check_read(bit [11:0] addr);
    bit [31:0] got;
    bit err;
    bit [31:0] want;
    want = expected(addr);
    transfer(0, addr, $urandom, 4'h0, got, err);
    if (err !== !is_mapped(addr)) note_fail($sformatf("read %03h: PSLVERR %0b", addr, err));
    else if (!err && got !== want)
      note_fail($sformatf("read %03h: %08h, expected %08h", addr, got, want));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] got);
    bit err;
    transfer(0, addr, $urandom, 4'h0, got, err);
    if (err) note_fail($sformatf("read %03h: PSLVERR", addr));
  endtask

  // Whether a command write is refused
  function automatic bit cmd_refused(bit [31:0] data);
    bit [1:0] scope;
    bit [1:0] part;
    scope = data[3:2];
    part  = data[5:4];
    if (u_dut.maint_busy) return 1;
    if (scope == 3 || part >= PARTS) return 1;
    if (scope == 1 && (setway_model[15:0] >= SETS || setway_model[23:16] >= WAYS)) return 1;
    return 0;
  endfunction

  // Write and update the models of the plain registers
  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, bit gap = 1);
    bit [31:0] got;
    bit err;
    bit [11:0] a;
    bit want_err;
    a = addr & 12'hFFC;
    want_err = !is_mapped(a) || (a == OFF_MAINT_CMD && strb[0] && cmd_refused(data));
    if (a == OFF_MAINT_CMD && strb[0] && !want_err) begin
      maint_cmd_model = data[5:0];
      command_started(data);
    end
    transfer(1, addr, data, strb, got, err, gap);
    if (err !== want_err) note_fail($sformatf("write %03h: PSLVERR %0b", addr, err));
    if (!is_mapped(a)) return;
    if (a >= OFF_GMASK && a < OFF_GMASK + 16 && strb[0])
      mask_model[(a-OFF_GMASK)>>2] = data & ((32'd1 << GROUPS) - 1);
    if (a == OFF_IRQ_ENABLE && strb[0]) irq_enable_model = data[2:0];
    if (a == OFF_IRQ_STATUS && strb[0]) irq_status_model &= ~data[2:0];
    if (a == OFF_MAINT_STATUS && strb[0] && data[1]) maint_done_model = 0;
    if (a == OFF_MAINT_BASE_LO) base_lo_model = merge(base_lo_model, data, strb) & 32'hFFFF_FFC0;
    if (a == OFF_MAINT_BASE_HI && strb[0]) base_hi_model = data[7:0];
    if (a == OFF_MAINT_LINES) lines_model = merge(lines_model, data, strb);
    if (a == OFF_MAINT_SETWAY) setway_model = merge(setway_model, data, strb) & 32'h00FF_FFFF;
    if (a == OFF_SCRUB_CTRL) scrub_model = merge(scrub_model, data, strb) & SCRUB_CTRL_BITS;
    if (a == OFF_ERR_STATUS && strb[1] && data[8]) begin
      err_valid_model = 0;
      err_overflow_model = 0;
      err_class_model = 0;
      err_addr_model = 0;
    end
    if (a >= OFF_ERR_COUNT && a < OFF_ERR_COUNT + 32) begin
      err_count_model[2*a[4:2]] = 0;
      err_count_model[2*a[4:2]+1] = 0;
    end
    if (a >= OFF_COUNTER) counter_model[(a-OFF_COUNTER)>>4][a[3:2]] = 0;
  endtask

  task automatic check_masks(string phase);
    if (scrub_enable !== scrub_model[0] || scrub_interval !== scrub_model[31:8])
      note_fail($sformatf("%s: scrubber control %0b %0d, expected %0b %0d", phase, scrub_enable,
                          scrub_interval, scrub_model[0], scrub_model[31:8]));
    for (int p = 0; p < PARTS; p++)
      if (gmask[p*GROUPS+:GROUPS] !== mask_model[p][GROUPS-1:0])
        note_fail($sformatf(
                  "%s: rg_gmask partition %0d is %0h, expected %0h",
                  phase,
                  p,
                  gmask[p*GROUPS+:GROUPS],
                  mask_model[p]
                  ));
  endtask

  task automatic reset_model();
    for (int p = 0; p < 4; p++) mask_model[p] = (p < PARTS) ? (32'd1 << GROUPS) - 1 : 0;
    irq_enable_model = 0;
    maint_cmd_model = 0;
    base_lo_model = 0;
    base_hi_model = 0;
    lines_model = 0;
    setway_model = 0;
    scrub_model = SCRUB_CTRL_RESET;
    foreach (err_count_model[c]) err_count_model[c] = 0;
    err_valid_model = 0;
    err_overflow_model = 0;
    err_class_model = 0;
    err_addr_model = 0;
    foreach (counter_model[p, k]) counter_model[p][k] = 0;
    steps.delete();
    command_busy = 0;
    step_repeat = 0;
    ms_pending = 0;
    wb_pending = 0;
    end_phase = 0;
    maint_done_model = 0;
    irq_status_model = 0;
  endtask

  task automatic finish(string phase);
    $display("[%s] %s: %0d mismatches", NAME, phase, errors);
    if (errors == 0) passed++;
    else failed++;
    errors = 0;
  endtask

  task automatic quiet_inputs();
    err_valid = 0;
    err_code = 0;
    err_addr = 0;
    evt_valid = 0;
    evt_part = 0;
    evt_hit = 0;
    evt_evict = 0;
    evt_wback = 0;
    wb_fail_valid = 0;
  endtask

  initial begin
    int seed;
    bit [31:0] got;
    bit err;
    done   = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    cyc = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 13 + SEED));
    rst_n = 0;
    init_done = 0;
    quiet_inputs();
    flt_valid = 0;
    flt_line = 0;
    flt_ovf = 0;
    flt_drop_line = 0;
    responder_mode = RESP_QUIET;
    idle();
    reset_model();
    repeat (3) @(negedge clk);

    // Access in the first cycle after reset
    rst_n = 1;
    check_read(OFF_ID);
    check_masks("first_access");
    if (irq !== 1'b0) note_fail("irq raised");
    finish("first_access");

    // Reset value of every mapped register
    for (int a = 0; a < 12'h200; a += 4) if (is_mapped(a)) check_read(a);
    init_done = 1;
    check_read(OFF_STATUS);
    init_done = 0;
    check_read(OFF_STATUS);
    init_done = 1;
    finish("reset_values");

    // Read-only registers ignore writes
    for (int a = 0; a <= OFF_STATUS; a += 4) begin
      write(a, $urandom, 4'hF);
      check_read(a);
    end
    foreach (ro_words[i]) begin
      write(ro_words[i], $urandom, 4'hF);
      check_read(ro_words[i]);
    end
    check_masks("read_only");
    finish("read_only");

    // Plain read-write registers under random data and strobes
    for (int i = 0; i < 400; i++) begin
      bit [11:0] a;
      a = rw_words[$urandom%rw_words.size()];
      if (a >= OFF_GMASK && a < OFF_GMASK + 16) a = OFF_GMASK + 4 * ($urandom % PARTS);
      write(a, $urandom, $urandom);
      check_masks("rw_strobes");
      if ($urandom % 2) check_read(a);
    end
    write(OFF_IRQ_ENABLE, 0, 4'hF);
    finish("rw_strobes");

    // Every word of the space, and byte offsets inside mapped words
    for (int a = 0; a < 4096; a += 4) check_read(a);
    for (int i = 0; i < 300; i++) begin
      bit [11:0] a;
      a = $urandom;
      if ((a & 12'hFFC) == OFF_MAINT_CMD) continue;
      if ($urandom % 2) check_read(a);
      else write(a, $urandom, $urandom);
      check_masks("unmapped");
    end
    write(OFF_IRQ_STATUS, 7, 4'hF);
    write(OFF_IRQ_ENABLE, 0, 4'hF);
    finish("unmapped");

    test_irq();
    test_error_log();
    test_counters();
    test_flt();
    test_maint();

    // Reset in mid-traffic returns every register to its reset value
    for (int p = 0; p < PARTS; p++) write(OFF_GMASK + 4 * p, 0, 4'h1);
    write(OFF_IRQ_ENABLE, 7, 4'h1);
    write(OFF_MAINT_LINES, 5, 4'hF);
    check_masks("reset_mid_traffic");
    responder_mode = RESP_RANDOM;
    start_range(34'h1000, 3000, 1, 0);
    repeat (200) @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = OFF_GMASK;
    pwdata = 0;
    pstrb = 4'hF;
    err_valid = '1;
    err_code = {SRCS{4'd3}};
    evt_valid = 1;
    @(negedge clk);
    rst_n   = 0;
    penable = 1;
    @(negedge clk);
    idle();
    quiet_inputs();
    responder_mode = RESP_QUIET;
    @(negedge clk);
    rst_n = 1;
    reset_model();
    check_masks("reset_mid_traffic");
    if (mt_valid !== 1'b0) note_fail("step offered after reset");
    for (int a = 0; a < 12'h200; a += 4) if (is_mapped(a)) check_read(a);
    write(OFF_GMASK + 4 * (PARTS - 1), 1, 4'h1);
    check_read(OFF_GMASK + 4 * (PARTS - 1));
    check_masks("reset_mid_traffic");
    finish("reset_mid_traffic");

    done = 1;
  end

endmodule
