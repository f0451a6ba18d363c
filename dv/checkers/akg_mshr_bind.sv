// MSHR checker binding
bind akg_mshr akg_mshr_chk #(
    .MSHRS(MSHRS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tp_t1_valid(tp_t1_valid),
    .cam_hit(cam_hit),
    .valid_reg(valid_reg),
    .closed_reg(closed_reg),
    .fetch_reg(fetch_reg),
    .ms_free_valid(ms_free_valid),
    .ms_free_idx(ms_free_idx),
    .tp_ms_alloc_valid(tp_ms_alloc_valid),
    .tp_ms_alloc_idx(tp_ms_alloc_idx),
    .tp_ms_merge_valid(tp_ms_merge_valid),
    .tp_ms_merge_idx(tp_ms_merge_idx),
    .ms_fill_valid(ms_fill_valid),
    .ms_fill_idx(ms_fill_idx),
    .tp_fill_grant(tp_fill_grant),
    .tp_fill_cmt_valid(tp_fill_cmt_valid),
    .tp_fill_cmt_idx(tp_fill_cmt_idx),
    .ms_dt_fill_valid(ms_dt_fill_valid),
    .ms_fetch_valid(ms_fetch_valid),
    .ms_fetch_idx(ms_fetch_idx),
    .wb_fetch_ready(wb_fetch_ready),
    .wb_ms_r_valid(wb_ms_r_valid),
    .wb_ms_r_idx(wb_ms_r_idx)
);
