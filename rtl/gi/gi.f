rtl/gi/bol_gi_ring.v
rtl/gi/bol_gi_rot.v
rtl/gi/bol_gi_metric_corr.v
rtl/gi/bol_gi_metric_p2.v
rtl/gi/bol_gi_metric.v
rtl/gi/bol_gi_align.v
rtl/gi/bol_gi_p1ev.v
rtl/gi/bol_gi_p1chk.v
rtl/gi/bol_gi_base.v
rtl/gi/bol_gi_link.v
rtl/gi/bol_gi_spphase.v
rtl/gi/bol_gi_win.v
rtl/gi/bol_gi.v
