// Register block checker
module akg_regs_chk #(
    parameter PARTS  = 4,
    parameter GROUPS = 4
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_apb_psel,
    input wire                    s_apb_penable,
    input wire                    s_apb_pwrite,
    input wire [            11:0] s_apb_paddr,
    input wire                    s_apb_pready,
    input wire                    s_apb_pslverr,
    input wire                    irq,
    input wire [PARTS*GROUPS-1:0] rg_gmask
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
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> rg_gmask == {PARTS * GROUPS{1'b1}});

  a_mask_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      access && s_apb_pwrite
  ) |-> $stable(
      rg_gmask
  ));

  a_irq_low :
  assert property (@(posedge clk) disable iff (!rst_n) !irq);

endmodule
