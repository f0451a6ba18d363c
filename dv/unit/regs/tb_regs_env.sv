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

  // Register map as documented
  localparam [11:0] OFF_ID = 12'h000;
  localparam [11:0] OFF_VERSION = 12'h004;
  localparam [11:0] OFF_BUILD0 = 12'h008;
  localparam [11:0] OFF_BUILD1 = 12'h00C;
  localparam [11:0] OFF_STATUS = 12'h010;
  localparam [11:0] OFF_GMASK = 12'h080;
  localparam [31:0] ID_VALUE = 32'h414B_4753;
  localparam [31:0] VERSION_VALUE = 32'h0000_0001;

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

  akg_regs #(
      .WAYS (WAYS),
      .SETS (SETS),
      .MSHRS(MSHRS),
      .WBUFS(WBUFS),
      .PARTS(PARTS)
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
      .fe_err_valid(1'b0),
      .fe_err_code(4'd0),
      .fe_err_addr(40'd0),
      .rg_gmask(gmask),
      .tp_evt_valid(1'b0),
      .tp_evt_kind(2'd0),
      .tp_evt_part(2'd0),
      .tp_err_valid(1'b0),
      .tp_err_code(4'd0),
      .tp_err_addr(40'd0),
      .dt_err_valid(1'b0),
      .dt_err_code(4'd0),
      .dt_err_addr(40'd0),
      .wb_err_valid(1'b0),
      .wb_err_code(4'd0),
      .wb_err_addr(40'd0)
  );

  // Expected mask of each partition
  bit [31:0] mask_model[4];
  int errors;

  task automatic note_fail(string what);
    errors++;
    if (errors <= 10) $error("[%s] %s", NAME, what);
  endtask

  function automatic bit is_mapped(bit [11:0] addr);
    bit [11:0] a;
    a = addr & 12'hFFC;
    if (a <= OFF_STATUS) return 1;
    if (a >= OFF_GMASK && a < OFF_GMASK + 4 * PARTS) return 1;
    return 0;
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
      default: begin
        if (is_mapped(a)) return mask_model[(a-OFF_GMASK)>>2];
        return 0;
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
                          output bit [31:0] rdata, output bit err);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    pprot = $urandom;
    @(negedge clk);
    penable = 1;
    #1;
    if (pready !== 1'b1) note_fail("PREADY low in the access phase");
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    if ($urandom % 2) begin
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

  task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [31:0] got;
    bit err;
    bit [11:0] a;
    transfer(1, addr, data, strb, got, err);
    if (err !== !is_mapped(addr)) note_fail($sformatf("write %03h: PSLVERR %0b", addr, err));
    a = addr & 12'hFFC;
    if (is_mapped(a) && a >= OFF_GMASK && strb[0])
      mask_model[(a-OFF_GMASK)>>2] = data & ((32'd1 << GROUPS) - 1);
  endtask

  task automatic check_masks(string phase);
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
  endtask

  task automatic finish(string phase);
    $display("[%s] %s: %0d mismatches", NAME, phase, errors);
    if (errors == 0) passed++;
    else failed++;
    errors = 0;
  endtask

  initial begin
    int seed;
    bit [31:0] got;
    bit err;
    done   = 0;
    passed = 0;
    failed = 0;
    errors = 0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed * 13 + SEED));
    rst_n = 0;
    init_done = 0;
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
    for (int a = 0; a < 12'h100; a += 4) if (is_mapped(a)) check_read(a);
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
    check_masks("read_only");
    finish("read_only");

    // Masks under random data and strobes
    for (int i = 0; i < 400; i++) begin
      int p;
      p = $urandom % PARTS;
      write(OFF_GMASK + 4 * p, $urandom, $urandom);
      check_masks("mask_strobes");
      if ($urandom % 2) check_read(OFF_GMASK + 4 * p);
    end
    finish("mask_strobes");

    // Every word of the space, and byte offsets inside mapped words
    for (int a = 0; a < 4096; a += 4) check_read(a);
    for (int i = 0; i < 300; i++) begin
      bit [11:0] a;
      a = $urandom;
      if ($urandom % 2) check_read(a);
      else write(a, $urandom, $urandom);
      check_masks("unmapped");
    end
    finish("unmapped");

    // Reset in mid-traffic returns the masks to every group
    for (int p = 0; p < PARTS; p++) write(OFF_GMASK + 4 * p, 0, 4'h1);
    check_masks("reset_mid_traffic");
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = OFF_GMASK;
    pwdata = 0;
    pstrb = 4'hF;
    @(negedge clk);
    rst_n   = 0;
    penable = 1;
    @(negedge clk);
    idle();
    @(negedge clk);
    rst_n = 1;
    reset_model();
    check_masks("reset_mid_traffic");
    write(OFF_GMASK + 4 * (PARTS - 1), 1, 4'h1);
    check_read(OFF_GMASK + 4 * (PARTS - 1));
    check_masks("reset_mid_traffic");
    finish("reset_mid_traffic");

    done = 1;
  end

endmodule
