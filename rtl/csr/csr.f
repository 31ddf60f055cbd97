rtl/csr/bol_csr_cap_cir.v
rtl/csr/bol_csr_cap_con.v
rtl/csr/bol_csr_chan.v
rtl/csr/bol_csr.v
