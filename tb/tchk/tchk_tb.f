+incdir+tb/common
tb/common/ucs_apb_if.sv
tb/lnk/ucs_lnk_tx_model_pkg.sv
tb/lnk/ucs_lnk_rx_model_pkg.sv
tb/tgen/ucs_tcell_pkg.sv
tb/tchk/ucs_tchk_model_pkg.sv
tb/tchk/ucs_tchk_tb.sv
