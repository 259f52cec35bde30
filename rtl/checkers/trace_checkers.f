+incdir+rtl/include
rtl/checkers/ucs_apb_chk.sv
rtl/checkers/ucs_chk_pulse_guard.sv
rtl/checkers/ucs_trc_cap_chk.sv
rtl/checkers/ucs_trc_rpl_chk.sv
rtl/checkers/ucs_trc_cmp_chk.sv
rtl/checkers/ucs_trc_apb_chk.sv
rtl/checkers/ucs_trc_mem_chk.sv
rtl/checkers/ucs_trace_bind.sv
