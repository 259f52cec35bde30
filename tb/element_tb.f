tb/ucs_model_pkg.sv
tb/ucs_element_tb_pkg.sv
tb/ucs_element_tb.sv
