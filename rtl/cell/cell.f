rtl/cell/bol_cell_class.v
rtl/cell/bol_cell_hold.v
rtl/cell/bol_cell.v
rtl/cell/bol_cell_mux_port.v
rtl/cell/bol_cell_mux.v
