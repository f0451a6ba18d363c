// Register block checker binding
bind akg_regs akg_regs_chk #(
    .PARTS (PARTS),
    .GROUPS(GROUPS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .rg_gmask(rg_gmask)
);
