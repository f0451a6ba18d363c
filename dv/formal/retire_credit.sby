[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang akg_data_retire.v akg_retire_formal.sv --top akg_retire_formal
prep -top akg_retire_formal
memory_map
opt -fast

[files]
../../rtl/akg_data_retire.v
akg_retire_formal.sv
