tb/common/ucs_apb_if.sv
tb/trace/ucs_trace_model_pkg.sv
tb/trace/ucs_trace_tb_pkg.sv
tb/trace/ucs_trace_tb.sv
