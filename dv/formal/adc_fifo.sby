# ============================================================================
# adc_fifo.sby : ADC FIFO proofs with both clocks free
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bol_fv_adc_fifo bol_rst_sync.v bol_sync2.v bol_adc_fifo.v bol_fv_adc_fifo.sv
prep -top bol_fv_adc_fifo

[files]
../../rtl/common/bol_rst_sync.v
../../rtl/common/bol_sync2.v
../../rtl/adc/bol_adc_fifo.v
bol_fv_adc_fifo.sv
