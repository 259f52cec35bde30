-f rtl/element.f
-f rtl/checkers/checkers.f
tb/common/ucs_apb_if.sv
tb/ucs_model_pkg.sv
tb/ucs_element_tb_pkg.sv
tb/trace/ucs_trace_model_pkg.sv
tb/trace/ucs_trace_sys_tb.sv
