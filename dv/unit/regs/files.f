+incdir+rtl
+incdir+dv/unit/regs
rtl/akg_regs_errlog.v
rtl/akg_regs_counters.v
rtl/akg_maint.v
rtl/akg_regs.v
dv/checkers/akg_regs_chk.sv
dv/checkers/akg_regs_bind.sv
dv/checkers/akg_apb_port_chk.sv
dv/unit/regs/tb_regs_env.sv
dv/unit/regs/tb_regs.sv
