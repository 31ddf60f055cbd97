-f rtl/common/common.f
-f rtl/adc/adc.f
-f rtl/rsmp/rsmp.f
-f rtl/p1/p1.f
-f rtl/gi/gi.f
-f rtl/fft/fft.f
-f rtl/trk/trk.f
-f rtl/chest/chest.f
-f rtl/eq/eq.f
-f rtl/cell/cell.f
-f rtl/ctl/ctl.f
-f rtl/csr/csr.f
rtl/top/bol_demod.v
