# ============================================================================
# fft_sched.sby : FFT scheduler proofs at two channels
# ============================================================================
[tasks]
safety
wait
wait_steady
slot_class
cover

[options]
safety: mode prove
safety: depth 6
wait: mode bmc
wait: depth 20
wait_steady: mode prove
wait_steady: depth 26
slot_class: mode bmc
slot_class: depth 24
cover: mode cover
cover: depth 18

[engines]
smtbmc yices

[script]
safety: read_slang -DFORMAL -I . --top bol_fv_fft_sched -G MODE=0 bol_fft_sched.v bol_fv_fft_sched.sv
wait: read_slang -DFORMAL -I . --top bol_fv_fft_sched -G MODE=1 bol_fft_sched.v bol_fv_fft_sched.sv
wait_steady: read_slang -DFORMAL -I . --top bol_fv_fft_sched -G MODE=2 bol_fft_sched.v bol_fv_fft_sched.sv
slot_class: read_slang -DFORMAL -I . --top bol_fv_fft_sched -G MODE=3 bol_fft_sched.v bol_fv_fft_sched.sv
cover: read_slang -DFORMAL -I . --top bol_fv_fft_sched -G MODE=0 bol_fft_sched.v bol_fv_fft_sched.sv
prep -top bol_fv_fft_sched
flatten
wreduce
memory_map
opt -full

[files]
../../rtl/include/bol_defs.vh
../../rtl/include/bol_ports.vh
../../rtl/fft/bol_fft_sched.v
bol_fv_fft_sched.sv
