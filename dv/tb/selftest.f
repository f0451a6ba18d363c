+define+AKG_SELFTEST
-f dv/tb/env.f
dv/tb/akg_selftest_slc.sv
dv/tb/akg_tb.sv
