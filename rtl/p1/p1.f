rtl/p1/bol_p1_sine_rom.v
rtl/p1/bol_p1_sincos.v
rtl/p1/bol_p1_corr.v
rtl/p1/bol_p1_cordic.v
rtl/p1/bol_p1_peak.v
rtl/p1/bol_p1_tbl.v
rtl/p1/bol_p1_pass.v
rtl/p1/bol_p1_dec.v
rtl/p1/bol_p1.v
