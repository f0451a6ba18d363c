[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang akg_secded_enc.v akg_secded_dec.v akg_data_row_enc.v akg_data_row_dec.v akg_buf_dec.v akg_wbuf_aw.v akg_wbuf_fetch.v akg_wbuf_wbeat.v akg_wbuf.v akg_ram_1r1w.v akg_wbuf_formal.sv --top akg_wbuf_formal
prep -top akg_wbuf_formal
memory_map
opt -fast

[files]
../../rtl/akg_defs.vh
../../rtl/akg_secded_enc.v
../../rtl/akg_secded_dec.v
../../rtl/akg_data_row_enc.v
../../rtl/akg_data_row_dec.v
../../rtl/akg_buf_dec.v
../../rtl/akg_wbuf_aw.v
../../rtl/akg_wbuf_fetch.v
../../rtl/akg_wbuf_wbeat.v
../../rtl/akg_wbuf.v
../../rtl/akg_ram_1r1w.v
akg_wbuf_formal.sv
