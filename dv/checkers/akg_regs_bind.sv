// Register block checker binding
bind akg_regs akg_regs_chk #(
    .PARTS (PARTS),
    .GROUPS(GROUPS),
    .SET_W (SET_W),
    .WAYS  (WAYS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    // The register files and the engine leave reset a cycle late, on the unit's copy of rst_n
    .regs_rst_n(rst_n && reset_n_reg),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .rg_gmask(rg_gmask),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .rg_mt_valid(rg_mt_valid),
    .rg_mt_op(rg_mt_op),
    .rg_mt_set(rg_mt_set),
    .rg_mt_ways(rg_mt_ways),
    .rg_mt_range(rg_mt_range),
    .rg_mt_lo(rg_mt_lo),
    .rg_mt_hi(rg_mt_hi),
    .tp_mt_ready(tp_mt_ready),
    .tp_mt_done_valid(tp_mt_done_valid),
    .tp_mt_done_acted(tp_mt_done_acted),
    .tp_mt_done_way(tp_mt_done_way),
    .maint_busy(maint_busy),
    .maint_done(maint_done),
    .maint_done_reg(maint_done_reg),
    .rg_flt_clear(rg_flt_clear),
    .rg_flt_ovf_clear(rg_flt_ovf_clear)
);
