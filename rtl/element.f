+incdir+rtl/include
rtl/ucs_fs_delay.v
rtl/ucs_timing.v
rtl/ucs_decode.v
rtl/ucs_arbiter.v
rtl/ucs_dataswitch.v
rtl/ucs_ack.v
rtl/ucs_element.v
