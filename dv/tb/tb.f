+incdir+rtl
-f rtl/akg_slc.f
dv/checkers/akg_apb_port_chk.sv
dv/checkers/akg_axi_port_chk.sv
dv/checkers/akg_data_bind.sv
dv/checkers/akg_data_chk.sv
dv/checkers/akg_front_bind.sv
dv/checkers/akg_front_chk.sv
dv/checkers/akg_mshr_bind.sv
dv/checkers/akg_mshr_chk.sv
dv/checkers/akg_regs_bind.sv
dv/checkers/akg_regs_chk.sv
dv/checkers/akg_repl_bind.sv
dv/checkers/akg_repl_chk.sv
dv/checkers/akg_slc_port_bind.sv
dv/checkers/akg_tagpipe_bind.sv
dv/checkers/akg_tagpipe_chk.sv
dv/checkers/akg_wbuf_bind.sv
dv/checkers/akg_wbuf_chk.sv
dv/checkers/akg_inv_chk.sv
dv/checkers/akg_inv_bind.sv
dv/checkers/akg_cover_chk.sv
dv/checkers/akg_cover_bind.sv
dv/checkers/akg_pipe_chk.sv
dv/checkers/akg_pipe_bind.sv
-f dv/tb/env.f
dv/checkers/akg_fill_window_monitor.sv
dv/tb/akg_tb.sv
dv/checkers/akg_commit_monitor.sv
dv/checkers/akg_commit_monitor_bind.sv
