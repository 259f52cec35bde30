tb/common/ucs_apb_if.sv
rtl/checkers/ucs_apb_chk.sv
rtl/checkers/ucs_chk_pulse_guard.sv
tb/common/ucs_utopia_tx_phy.sv
tb/lnk/ucs_lnk_tx_model_pkg.sv
tb/lnk/ucs_lnk_rx_model_pkg.sv
tb/lnk/ucs_lnk_rx_stim_pkg.sv
tb/opc/ucs_opc_model_pkg.sv
tb/opc/ucs_opc_tb.sv
