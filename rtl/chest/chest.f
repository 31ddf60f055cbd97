rtl/chest/bol_chest.v
rtl/chest/bol_chest_recip.v
rtl/chest/bol_chest_unload.v
rtl/chest/bol_chest_ctrl.v
rtl/chest/bol_chest_col.v
rtl/chest/bol_chest_rot.v
rtl/chest/bol_chest_turn.v
rtl/chest/bol_chest_eq.v
rtl/chest/bol_chest_spread.v
rtl/chest/bol_chest_cir.v
rtl/chest/bol_chest_centre.v
rtl/chest/bol_chest_centre_avg.v
rtl/chest/bol_chest_image.v
