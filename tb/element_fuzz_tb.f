tb/ucs_model_pkg.sv
tb/ucs_element_fuzz_tb.sv
