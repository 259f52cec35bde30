tb/lib/ucs_lib_sync_tb.sv
