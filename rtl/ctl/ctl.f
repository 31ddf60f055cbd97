rtl/ctl/bol_ctl.v
