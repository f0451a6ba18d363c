+incdir+rtl
rtl/akg_regs.v
dv/checkers/akg_regs_chk.sv
dv/checkers/akg_regs_bind.sv
dv/unit/regs/tb_regs_env.sv
dv/unit/regs/tb_regs.sv
