rtl/common/rfl_reset_sync.v
rtl/common/rfl_ram_sp.v
rtl/common/rfl_ram_1r1w.v
rtl/common/rfl_fifo.v
rtl/common/rfl_skid.v
rtl/control/rfl_control_pdregs.v
rtl/control/rfl_control_stage.v
rtl/control/rfl_control_status.v
rtl/control/rfl_control_jobs.v
rtl/control/rfl_control.v
rtl/ingress/rfl_ingress_sine_rom.v
rtl/ingress/rfl_ingress_dc.v
rtl/ingress/rfl_ingress_nco.v
rtl/ingress/rfl_ingress_cmul.v
rtl/ingress/rfl_ingress_power.v
rtl/ingress/rfl_ingress_gain.v
rtl/ingress/rfl_ingress.v
rtl/symbol_timing/rfl_symbol_timing.v
rtl/fft/rfl_fft_twiddle_rom.v
rtl/fft/rfl_fft_twiddle.v
rtl/fft/rfl_fft_mem.v
rtl/fft/rfl_fft_seq.v
rtl/fft/rfl_fft_bfly.v
rtl/fft/rfl_fft_readout.v
rtl/fft/rfl_fft.v
rtl/buffers/rfl_buffers_rb.v
rtl/buffers/rfl_buffers_slots.v
rtl/buffers/rfl_buffers_analyzer.v
rtl/buffers/rfl_buffers_jobs.v
rtl/buffers/rfl_buffers_enum.v
rtl/buffers/rfl_buffers.v
rtl/seqgen/rfl_seqgen_jump_table.v
rtl/seqgen/rfl_seqgen.v
rtl/chest/rfl_chest_seg.v
rtl/chest/rfl_chest_ls.v
rtl/chest/rfl_chest_fir.v
rtl/chest/rfl_chest_smooth.v
rtl/chest/rfl_chest_noise.v
rtl/chest/rfl_chest_interp.v
rtl/chest/rfl_chest_track.v
rtl/chest/rfl_chest.v
rtl/equalizer/rfl_eq_recip_table.v
rtl/equalizer/rfl_eq_recip.v
rtl/equalizer/rfl_eq_out.v
rtl/equalizer/rfl_equalizer.v
rtl/top/rfl_top.v
