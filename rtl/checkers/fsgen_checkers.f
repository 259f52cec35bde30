+incdir+rtl/include
rtl/checkers/ucs_chk_pulse_guard.sv
rtl/checkers/ucs_apb_chk.sv
rtl/checkers/ucs_fsg_timer_chk.sv
rtl/checkers/ucs_fsg_skew_chk.sv
rtl/checkers/ucs_fsgen_bind.sv
