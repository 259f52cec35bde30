tb/lib/ucs_lib_fifo_tb.sv
