# ============================================================================
# gi_ring.sby : ring read port proofs at a 16-point ring
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I . --top bol_fv_gi_ring bol_ram_sp.v bol_gi_ring.v bol_fv_gi_ring.sv
prep -top bol_fv_gi_ring

[files]
../../rtl/include/bol_defs.vh
../../rtl/common/bol_ram_sp.v
../../rtl/gi/bol_gi_ring.v
bol_fv_gi_ring.sv
