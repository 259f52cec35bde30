+incdir+rtl/include
rtl/ucs_lib_ram_sp.v
rtl/ucs_trc_tap.v
rtl/ucs_trc_trig.v
rtl/ucs_trc_cap.v
rtl/ucs_trc_rpl.v
rtl/ucs_trc_cmp.v
rtl/ucs_trc_apb.v
rtl/ucs_trace.v
