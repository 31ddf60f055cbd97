rtl/rsmp/bol_rsmp_cordic.v
rtl/rsmp/bol_rsmp_chfilt.v
rtl/rsmp/bol_rsmp_farrow.v
rtl/rsmp/bol_rsmp.v
