# ============================================================================
# csr_banks.sby : configuration bank proofs at two channels
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top bol_fv_csr_banks bol_ram_sp_bb.v bol_csr_cap_cir.v bol_csr_cap_con.v bol_csr_chan.v bol_csr.v bol_fv_csr_banks.sv
prep -top bol_fv_csr_banks

[files]
../../rtl/include/bol_defs.vh
../../rtl/include/bol_regs.vh
../../rtl/include/bol_ports.vh
../../rtl/csr/bol_csr_cap_cir.v
../../rtl/csr/bol_csr_cap_con.v
../../rtl/csr/bol_csr_chan.v
../../rtl/csr/bol_csr.v
bol_fv_csr_banks.sv
bol_ram_sp_bb.v
