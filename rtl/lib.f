rtl/ucs_lib_ram_sp.v
