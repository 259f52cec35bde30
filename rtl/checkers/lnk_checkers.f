+incdir+rtl/include
rtl/checkers/ucs_lnk_tx_chk.sv
rtl/checkers/ucs_lnk_bind.sv
