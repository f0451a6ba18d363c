-Irtl
rtl/akg_ram_sp.v
rtl/akg_secded_enc.v
rtl/akg_secded_dec.v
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
dv/checkers/akg_tagpipe_chk.sv
dv/checkers/akg_tagpipe_bind.sv
dv/unit/tagpipe/tb_tagpipe.sv
