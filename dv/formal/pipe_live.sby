[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DCHECK_LIVE akg_secded_enc.v akg_secded_dec.v akg_data_row_enc.v akg_data_row_dec.v akg_buf_dec.v akg_ram_sp.v akg_ram_1r1w.v akg_tagpipe_array.v akg_tagpipe_decide.v akg_tagpipe_events.v akg_tagpipe_flt.v akg_tagpipe_sysop.v akg_tagpipe_mswait.v akg_tagpipe_arb.v akg_tagpipe_commit.v akg_tagpipe_lookup.v akg_tagpipe.v akg_repl.v akg_mshr_queue.v akg_mshr.v akg_wbuf_aw.v akg_wbuf_fetch.v akg_wbuf_wbeat.v akg_wbuf.v akg_pipe_formal.sv --top akg_pipe_formal
prep -top akg_pipe_formal
cutpoint akg_pipe_formal/w:u_tagpipe.t3_entry akg_pipe_formal/w:u_tagpipe.t3_copy0 akg_pipe_formal/w:u_tagpipe.t3_copy1 akg_pipe_formal/w:u_tagpipe.t3_copy0_taken akg_pipe_formal/w:u_tagpipe.t3_ce akg_pipe_formal/w:u_tagpipe.t3_ue
opt_clean
memory_map
opt -fast

[files]
../../rtl/akg_defs.vh
../../rtl/akg_tagpipe_op.vh
../../rtl/akg_secded_enc.v
../../rtl/akg_secded_dec.v
../../rtl/akg_data_row_enc.v
../../rtl/akg_data_row_dec.v
../../rtl/akg_buf_dec.v
../../rtl/akg_ram_sp.v
../../rtl/akg_ram_1r1w.v
../../rtl/akg_tagpipe_array.v
../../rtl/akg_tagpipe_decide.v
../../rtl/akg_tagpipe_events.v
../../rtl/akg_tagpipe_flt.v
../../rtl/akg_tagpipe_sysop.v
../../rtl/akg_tagpipe_mswait.v
../../rtl/akg_tagpipe_arb.v
../../rtl/akg_tagpipe_commit.v
../../rtl/akg_tagpipe_lookup.v
../../rtl/akg_tagpipe.v
../../rtl/akg_repl.v
../../rtl/akg_mshr_queue.v
../../rtl/akg_mshr.v
../../rtl/akg_wbuf_aw.v
../../rtl/akg_wbuf_fetch.v
../../rtl/akg_wbuf_wbeat.v
../../rtl/akg_wbuf.v
akg_pipe_formal.sv
