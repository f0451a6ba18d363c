+incdir+rtl
rtl/akg_ram_1r1w.v
rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
rtl/akg_data_row_enc.v
rtl/akg_data_row_dec.v
rtl/akg_buf_dec.v
rtl/akg_mshr_queue.v
rtl/akg_mshr.v
rtl/akg_wbuf_aw.v
rtl/akg_wbuf_fetch.v
rtl/akg_wbuf_wbeat.v
rtl/akg_wbuf.v
dv/checkers/akg_mshr_chk.sv
dv/checkers/akg_wbuf_chk.sv
dv/checkers/akg_mshr_bind.sv
dv/checkers/akg_wbuf_bind.sv
dv/unit/miss/tb_miss.sv
