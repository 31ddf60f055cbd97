rtl/trk/bol_trk.v
rtl/trk/bol_trk_cpchk.v
rtl/trk/bol_trk_cpe.v
rtl/trk/bol_trk_loop.v
rtl/trk/bol_trk_gifrac.v
rtl/trk/bol_trk_hold.v
rtl/trk/bol_trk_atan.v
rtl/trk/bol_trk_sdiv.v
rtl/trk/bol_trk_smul.v
rtl/trk/bol_trk_win.v
