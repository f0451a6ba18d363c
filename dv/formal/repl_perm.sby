[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL akg_repl.v akg_ram_1r1w.v akg_repl_formal.sv --top akg_repl_formal
prep -top akg_repl_formal

[files]
../../rtl/akg_defs.vh
../../rtl/akg_repl.v
../../rtl/akg_ram_1r1w.v
akg_repl_formal.sv
