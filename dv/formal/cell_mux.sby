# ============================================================================
# cell_mux.sby : output mux proofs at two and four channels
# ============================================================================
[tasks]
nch2
nch4
cover

[options]
nch2: mode prove
nch2: depth 4
nch4: mode prove
nch4: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
nch2: read_slang -DFORMAL --top bol_fv_cell_mux -G NCH=2 bol_cell_mux_port.v bol_cell_mux.v bol_fv_cell_mux.sv
nch4: read_slang -DFORMAL --top bol_fv_cell_mux -G NCH=4 bol_cell_mux_port.v bol_cell_mux.v bol_fv_cell_mux.sv
cover: read_slang -DFORMAL --top bol_fv_cell_mux -G NCH=4 bol_cell_mux_port.v bol_cell_mux.v bol_fv_cell_mux.sv
prep -top bol_fv_cell_mux

[files]
../../rtl/cell/bol_cell_mux_port.v
../../rtl/cell/bol_cell_mux.v
bol_fv_cell_mux.sv
