[options]
mode prove
depth 10
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang akg_secded_enc.v akg_secded_dec.v akg_data_row_enc.v akg_data_row_dec.v akg_data_hold.v akg_data_scrub.v akg_data_merge.v akg_data_ret.v akg_data_wq.v akg_data_fill.v akg_data_retire.v akg_ram_sp.v akg_data_stage.v akg_data.v akg_data_formal.sv --top akg_data_formal
prep -top akg_data_formal
cutpoint akg_data_formal/w:u_data.u_bank0.rdata akg_data_formal/w:u_data.u_bank1.rdata
opt_clean
memory_map
opt -fast

[files]
../../rtl/akg_defs.vh
../../rtl/akg_secded_enc.v
../../rtl/akg_secded_dec.v
../../rtl/akg_data_row_enc.v
../../rtl/akg_data_row_dec.v
../../rtl/akg_data_hold.v
../../rtl/akg_data_scrub.v
../../rtl/akg_data_merge.v
../../rtl/akg_data_ret.v
../../rtl/akg_data_wq.v
../../rtl/akg_data_fill.v
../../rtl/akg_data_retire.v
../../rtl/akg_ram_sp.v
../../rtl/akg_data_stage.v
../../rtl/akg_data.v
akg_data_formal.sv
