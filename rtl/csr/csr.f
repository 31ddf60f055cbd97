rtl/csr/bol_csr_chan.v
rtl/csr/bol_csr.v
