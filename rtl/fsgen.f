+incdir+rtl/include
rtl/ucs_fsg_regs.v
rtl/ucs_fsg_timer.v
rtl/ucs_fsg_testseq.v
rtl/ucs_fsg_outstage.v
rtl/ucs_fsg_arrival.v
rtl/ucs_fsg_skew.v
rtl/ucs_fsg_lstat.v
rtl/ucs_fsgen.v
