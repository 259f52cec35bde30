tb/ucs_model_pkg.sv
tb/ucs_fabric_e2e_pkg.sv
tb/ucs_fabric_tb.sv
