-f rtl/bol_demod.f
-f rtl/macros/macros.f
