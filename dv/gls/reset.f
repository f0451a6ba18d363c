+incdir+rtl
dv/gls/akg_slc_gls.sv
dv/gls/macros/fakeram7_128x64.v
dv/gls/macros/fakeram7_2048x39.v
dv/gls/macros/fakeregfile_128x64.v
dv/gls/macros/fakeregfile_32x46.v
dv/gls/macros/fakeregfile_64x64.v
dv/gls/akg_gls_reset_tb.sv
