tb/lib/ucs_lib_ram_sp_tb.sv
