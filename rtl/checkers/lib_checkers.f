rtl/checkers/ucs_chk_pulse_guard.sv
rtl/checkers/ucs_lib_sync_chk.sv
rtl/checkers/ucs_lib_async_fifo_chk.sv
rtl/checkers/ucs_lib_ram_sp_chk.sv
rtl/checkers/ucs_lib_crc8_chk.sv
rtl/checkers/ucs_lib_prbs31_chk.sv
rtl/checkers/ucs_lib_sync_bind.sv
rtl/checkers/ucs_lib_async_fifo_bind.sv
rtl/checkers/ucs_lib_ram_sp_bind.sv
rtl/checkers/ucs_lib_crc8_bind.sv
rtl/checkers/ucs_lib_prbs31_bind.sv
