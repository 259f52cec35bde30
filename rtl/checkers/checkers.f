rtl/checkers/ucs_chk_pulse_guard.sv
rtl/checkers/ucs_timing_chk.sv
rtl/checkers/ucs_arbiter_chk.sv
rtl/checkers/ucs_dataswitch_chk.sv
rtl/checkers/ucs_ack_chk.sv
rtl/checkers/ucs_element_chk.sv
rtl/checkers/ucs_bind.sv
