rtl/fft/bol_fft.v
rtl/fft/bol_fft_sched.v
rtl/fft/bol_fft_core.v
rtl/fft/bol_fft_datapath.v
rtl/fft/bol_fft_banks.v
rtl/fft/bol_fft_mem.v
rtl/fft/bol_fft_bfly.v
rtl/fft/bol_fft_cmul.v
rtl/fft/bol_fft_twiddle.v
rtl/fft/bol_fft_twiddle_rom.v
