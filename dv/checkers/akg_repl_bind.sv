// Replacement state checker binding
bind akg_repl akg_repl_chk #(
    .WAYS(WAYS),
    .SETS(SETS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tp_rp_rd_valid(tp_rp_rd_valid),
    .tp_rp_t3_group_mask(tp_rp_t3_group_mask),
    .tp_rp_t3_rsv(tp_rp_t3_rsv),
    .rp_t3_victim_valid(rp_t3_victim_valid),
    .rp_t3_victim_way(rp_t3_victim_way),
    .rp_t3_err(rp_t3_err),
    .tp_rp_upd_valid(tp_rp_upd_valid),
    .tp_rp_upd_alloc(tp_rp_upd_alloc),
    .rp_init_done(rp_init_done),
    .t3_valid(t3_valid_reg),
    .eff_bottom(eff_bottom),
    .tp_rp_t3_dirty(tp_rp_t3_dirty),
    .rp_t3_victim_dirty(rp_t3_victim_dirty),
    .t4_valid(t4_valid_reg),
    .t4_pos(t4_pos),
    .t4_bottom_copy(t4_bottom_reg),
    .t4_second_copy(t4_second_reg),
    .ram_wr_en(ram_wr_en),
    .ram_wr_data(ram_wr_data)
);
