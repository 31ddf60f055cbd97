rtl/eq/bol_eq.v
rtl/eq/bol_eq_nv.v
rtl/eq/bol_eq_nf.v
rtl/eq/bol_eq_pair.v
rtl/eq/bol_eq_cell.v
rtl/eq/bol_eq_mer.v
rtl/eq/bol_eq_recip.v
rtl/eq/bol_eq_recip_seed.v
