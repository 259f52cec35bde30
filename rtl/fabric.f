-f rtl/element.f
rtl/ucs_fabric_board.v
rtl/ucs_fabric16.v
