tb/lib/ucs_lib_crc8_tb.sv
