+incdir+rtl
+incdir+dv/env
+incdir+dv/tests
dv/gls/akg_slc_gls.sv
dv/gls/macros/fakeram7_128x64.v
dv/gls/macros/fakeram7_2048x39.v
dv/gls/macros/fakeregfile_128x64.v
dv/gls/macros/fakeregfile_32x46.v
dv/gls/macros/fakeregfile_64x64.v
dv/checkers/akg_apb_port_chk.sv
dv/checkers/akg_axi_port_chk.sv
dv/checkers/akg_slc_port_bind.sv
dv/env/akg_sys_if.sv
dv/env/akg_s_axi_if.sv
dv/env/akg_m_axi_if.sv
dv/env/akg_apb_if.sv
dv/env/akg_dv_pkg.sv
dv/tests/akg_test_pkg.sv
dv/tb/akg_tb.sv
