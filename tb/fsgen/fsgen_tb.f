tb/common/ucs_apb_if.sv
tb/fsgen/ucs_fsgen_model_pkg.sv
tb/fsgen/ucs_fsgen_tb.sv
