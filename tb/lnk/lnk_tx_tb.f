tb/lnk/ucs_lnk_tx_model_pkg.sv
tb/lnk/ucs_lnk_tx_tb.sv
