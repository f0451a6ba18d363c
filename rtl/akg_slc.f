rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
rtl/akg_ram_sp.v
rtl/akg_ram_1r1w.v
rtl/akg_buf_dec.v
rtl/akg_front_geom.v
rtl/akg_front_skid.v
rtl/akg_front_freelist.v
rtl/akg_front_iq.v
rtl/akg_front_rsplit.v
rtl/akg_front_rdata.v
rtl/akg_front_write.v
rtl/akg_front.v
rtl/akg_tagpipe_array.v
rtl/akg_tagpipe_decide.v
rtl/akg_tagpipe_events.v
rtl/akg_tagpipe_flt.v
rtl/akg_tagpipe_sysop.v
rtl/akg_tagpipe_mswait.v
rtl/akg_tagpipe_arb.v
rtl/akg_tagpipe_commit.v
rtl/akg_tagpipe_lookup.v
rtl/akg_tagpipe.v
rtl/akg_repl.v
rtl/akg_mshr_queue.v
rtl/akg_mshr.v
rtl/akg_wbuf_aw.v
rtl/akg_wbuf_fetch.v
rtl/akg_wbuf_wbeat.v
rtl/akg_wbuf.v
rtl/akg_data_row_enc.v
rtl/akg_data_row_dec.v
rtl/akg_data_wq.v
rtl/akg_data_fill.v
rtl/akg_data_scrub.v
rtl/akg_data_retire.v
rtl/akg_data_ret.v
rtl/akg_data_hold.v
rtl/akg_data_merge.v
rtl/akg_data_stage.v
rtl/akg_data.v
rtl/akg_regs_errlog.v
rtl/akg_regs_counters.v
rtl/akg_maint.v
rtl/akg_regs.v
rtl/akg_slc.v
