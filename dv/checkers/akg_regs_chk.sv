// Register block checker
module akg_regs_chk #(
    parameter PARTS  = 4,
    parameter GROUPS = 4,
    parameter SET_W  = 11,
    parameter WAYS   = 16,
    parameter WAY_W  = $clog2(WAYS)
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    regs_rst_n,
    input wire                    s_apb_psel,
    input wire                    s_apb_penable,
    input wire                    s_apb_pwrite,
    input wire [            11:0] s_apb_paddr,
    input wire                    s_apb_pready,
    input wire                    s_apb_pslverr,
    input wire                    irq,
    input wire [PARTS*GROUPS-1:0] rg_gmask,
    input wire [             2:0] irq_status_reg,
    input wire [             2:0] irq_enable_reg,
    input wire                    rg_mt_valid,
    input wire [             1:0] rg_mt_op,
    input wire [       SET_W-1:0] rg_mt_set,
    input wire [        WAYS-1:0] rg_mt_ways,
    input wire                    rg_mt_range,
    input wire [            33:0] rg_mt_lo,
    input wire [            33:0] rg_mt_hi,
    input wire                    tp_mt_ready,
    input wire                    tp_mt_done_valid,
    input wire                    tp_mt_done_acted,
    input wire [       WAY_W-1:0] tp_mt_done_way,
    input wire                    maint_busy,
    input wire                    maint_done,
    input wire                    maint_done_reg,
    input wire [             3:0] rg_flt_clear,
    input wire                    rg_flt_ovf_clear
);

  wire access = s_apb_psel && s_apb_penable;

  // Requester side: an access phase follows a setup phase with the same address
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(
      s_apb_psel && !s_apb_penable
  ));

  a_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ));

  // No wait states, errors only in an access phase
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n ##1 rst_n |-> s_apb_pready);

  // No transfer completes while in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_apb_pready);

  a_err_access :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> access);

  // Masks reset to every group and change only on a write
  a_mask_reset :
  assert property (@(posedge clk) !regs_rst_n ##1 regs_rst_n |-> rg_gmask == {PARTS * GROUPS{1'b1}});

  a_mask_write_only :
  assert property (@(posedge clk) disable iff (!regs_rst_n) $past(
      regs_rst_n
  ) && !$past(
      access && s_apb_pwrite
  ) |-> $stable(
      rg_gmask
  ));

  // The interrupt follows the enabled causes one cycle late
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!regs_rst_n) $past(
      regs_rst_n
  ) |-> irq == $past(
      |(irq_status_reg & irq_enable_reg)
  ));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |=> !irq);

  // A step is held with its fields until granted
  a_step_held :
  assert property (@(posedge clk) disable iff (!regs_rst_n) rg_mt_valid && !tp_mt_ready |=> rg_mt_valid &&
      $stable(
      {rg_mt_op, rg_mt_set, rg_mt_ways, rg_mt_range, rg_mt_lo, rg_mt_hi}
  ));

  a_step_busy :
  assert property (@(posedge clk) disable iff (!regs_rst_n) rg_mt_valid |-> maint_busy);

  // Exactly one result for every granted step
  int unsigned steps_out;

  always @(posedge clk) begin
    if (!regs_rst_n) steps_out <= 0;
    else steps_out <= steps_out + (rg_mt_valid && tp_mt_ready) - tp_mt_done_valid;
  end

  a_done_granted :
  assert property (@(posedge clk) disable iff (!regs_rst_n) tp_mt_done_valid |-> steps_out == 1);

  a_one_step :
  assert property (@(posedge clk) disable iff (!regs_rst_n) rg_mt_valid |-> steps_out == 0);

  // A step is sent again without the ways it already acted on; a step of the same command
  // with the same set and bounds is the same step, since the walk never repeats them
  reg [WAYS-1:0] acted_ways;
  reg [1 + SET_W + 68 - 1:0] step_key;
  reg step_key_valid;
  wire [1 + SET_W + 68 - 1:0] grant_key = {rg_mt_range, rg_mt_set, rg_mt_lo, rg_mt_hi};
  wire grant = rg_mt_valid && tp_mt_ready;
  wire same_step = step_key_valid && grant_key == step_key;

  always @(posedge clk) begin
    if (!regs_rst_n || !maint_busy) begin
      step_key_valid <= 1'b0;
      acted_ways <= '0;
    end else begin
      if (grant) begin
        step_key <= grant_key;
        step_key_valid <= 1'b1;
        if (!same_step) acted_ways <= '0;
      end
      if (tp_mt_done_valid && tp_mt_done_acted) acted_ways[tp_mt_done_way] <= 1'b1;
    end
  end

  a_way_once :
  assert property (@(posedge clk) disable iff (!regs_rst_n) grant && same_step |->
      (rg_mt_ways & acted_ways) == '0);

  // Completion ends a command with no step outstanding, and BUSY falls as DONE rises
  a_done_ends :
  assert property (@(posedge clk) disable iff (!regs_rst_n) maint_done |-> steps_out == 0 ##1 !maint_busy);

  a_busy_falls :
  assert property (@(posedge clk) disable iff (!regs_rst_n) $past(
      regs_rst_n
  ) && $fell(
      maint_busy
  ) |-> $past(
      maint_done
  ) && maint_done_reg && irq_status_reg[1]);

  // Table clears come only from a write
  a_flt_clear_write :
  assert property (@(posedge clk) disable iff (!rst_n) (|rg_flt_clear || rg_flt_ovf_clear) |->
      access && s_apb_pwrite);

endmodule
