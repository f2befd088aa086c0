rtl/common/rfl_ram_sp.v
rtl/fft/rfl_fft_twiddle_rom.v
rtl/fft/rfl_fft_twiddle.v
rtl/fft/rfl_fft_mem.v
rtl/fft/rfl_fft_seq.v
rtl/fft/rfl_fft_bfly.v
rtl/fft/rfl_fft_readout.v
rtl/fft/rfl_fft_sched.v
rtl/fft/rfl_fft_ssb.v
rtl/fft/rfl_fft.v
