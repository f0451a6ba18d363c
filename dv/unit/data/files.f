+incdir+rtl
rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
rtl/akg_ram_sp.v
rtl/akg_data_row_enc.v
rtl/akg_data_row_dec.v
rtl/akg_data_wq.v
rtl/akg_data_fill.v
rtl/akg_data_scrub.v
rtl/akg_data_retire.v
rtl/akg_data_ret.v
rtl/akg_data_hold.v
rtl/akg_data_merge.v
rtl/akg_data_stage.v
rtl/akg_data.v
dv/checkers/akg_data_chk.sv
dv/checkers/akg_data_bind.sv
dv/unit/data/data_if.sv
dv/unit/data/data_tb_pkg.sv
dv/unit/data/tb_data.sv
