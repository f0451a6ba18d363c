-Irtl
rtl/akg_ram_1r1w.v
rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
rtl/akg_data_row_enc.v
rtl/akg_data_row_dec.v
rtl/akg_buf_dec.v
rtl/akg_front_geom.v
rtl/akg_front_skid.v
rtl/akg_front_freelist.v
rtl/akg_front_iq.v
rtl/akg_front_rsplit.v
rtl/akg_front_rdata.v
rtl/akg_front_write.v
rtl/akg_front.v
dv/checkers/akg_front_chk.sv
dv/checkers/akg_front_bind.sv
dv/unit/front/tb_front.sv
