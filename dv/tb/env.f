+incdir+dv/env
+incdir+dv/tests
dv/env/akg_sys_if.sv
dv/env/akg_s_axi_if.sv
dv/env/akg_m_axi_if.sv
dv/env/akg_apb_if.sv
dv/env/akg_dv_pkg.sv
dv/tests/akg_test_pkg.sv
dv/tests/errors/akg_ram_probe.sv
dv/tests/errors/akg_counter_probe.sv
