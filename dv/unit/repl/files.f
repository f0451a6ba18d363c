+incdir+rtl
rtl/akg_ram_1r1w.v
rtl/akg_repl.v
dv/checkers/akg_repl_chk.sv
dv/checkers/akg_repl_bind.sv
dv/unit/repl/repl_model.sv
dv/unit/repl/tb_repl_env.sv
dv/unit/repl/tb_repl.sv
