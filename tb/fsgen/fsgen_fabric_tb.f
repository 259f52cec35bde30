-f rtl/fabric.f
-f rtl/checkers/checkers.f
tb/common/ucs_apb_if.sv
tb/ucs_model_pkg.sv
tb/fsgen/ucs_fsgen_model_pkg.sv
tb/fsgen/ucs_fsgen_fabric_tb.sv
