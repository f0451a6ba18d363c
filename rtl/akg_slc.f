rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
rtl/akg_ram_sp.v
rtl/akg_ram_1r1w.v
rtl/akg_front.v
rtl/akg_tagpipe.v
rtl/akg_repl.v
rtl/akg_mshr.v
rtl/akg_wbuf.v
rtl/akg_data.v
rtl/akg_regs.v
rtl/akg_slc.v
