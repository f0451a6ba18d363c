[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang akg_secded_enc.v akg_secded_dec.v akg_data_row_enc.v akg_data_row_dec.v akg_buf_dec.v akg_mshr.v akg_mshr_queue.v akg_ram_1r1w.v akg_merge_formal.sv --top akg_merge_formal
prep -top akg_merge_formal
memory_map
opt -fast

[files]
../../rtl/akg_defs.vh
../../rtl/akg_secded_enc.v
../../rtl/akg_secded_dec.v
../../rtl/akg_data_row_enc.v
../../rtl/akg_data_row_dec.v
../../rtl/akg_buf_dec.v
../../rtl/akg_mshr.v
../../rtl/akg_mshr_queue.v
../../rtl/akg_ram_1r1w.v
akg_merge_formal.sv
