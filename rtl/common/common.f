+incdir+rtl/include
rtl/common/bol_ram_sp.v
rtl/common/bol_sync2.v
rtl/common/bol_rst_sync.v
rtl/common/bol_sine.v
