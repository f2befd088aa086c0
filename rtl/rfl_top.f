rtl/common/rfl_reset_sync.v
rtl/common/rfl_ram_sp.v
rtl/common/rfl_ram_1r1w.v
rtl/common/rfl_fifo.v
rtl/common/rfl_skid.v
rtl/control/rfl_control_pdregs.v
rtl/control/rfl_control_stage.v
rtl/control/rfl_control_status.v
rtl/control/rfl_control_jobs.v
rtl/control/rfl_control_ssb.v
rtl/control/rfl_control_trk.v
rtl/control/rfl_control.v
rtl/ingress/rfl_ingress_sine_rom.v
rtl/ingress/rfl_ingress_dc.v
rtl/ingress/rfl_ingress_nco.v
rtl/ingress/rfl_ingress_cmul.v
rtl/ingress/rfl_ingress_power.v
rtl/ingress/rfl_ingress_gain.v
rtl/ingress/rfl_ingress.v
rtl/symbol_timing/rfl_symbol_timing_cpc.v
rtl/symbol_timing/rfl_symbol_timing.v
rtl/fft/rfl_fft_twiddle_rom.v
rtl/fft/rfl_fft_twiddle.v
rtl/fft/rfl_fft_mem.v
rtl/fft/rfl_fft_seq.v
rtl/fft/rfl_fft_bfly.v
rtl/fft/rfl_fft_readout.v
rtl/fft/rfl_fft_sched.v
rtl/fft/rfl_fft_ssb.v
rtl/fft/rfl_fft.v
rtl/buffers/rfl_buffers_rb.v
rtl/buffers/rfl_buffers_slots.v
rtl/buffers/rfl_buffers_analyzer.v
rtl/buffers/rfl_buffers_jobs.v
rtl/buffers/rfl_buffers_pdc.v
rtl/buffers/rfl_buffers_enum.v
rtl/buffers/rfl_buffers.v
rtl/seqgen/rfl_seqgen.v
rtl/chest/rfl_chest_seg.v
rtl/chest/rfl_chest_ls.v
rtl/chest/rfl_chest_fir.v
rtl/chest/rfl_chest_smooth.v
rtl/chest/rfl_chest_noise.v
rtl/chest/rfl_chest_interp.v
rtl/chest/rfl_chest_rotate.v
rtl/chest/rfl_chest_track.v
rtl/chest/rfl_chest.v
rtl/chest/rfl_chest_pdcch_walk.v
rtl/chest/rfl_chest_pdcch_dp.v
rtl/chest/rfl_chest_pdcch_noise.v
rtl/chest/rfl_chest_pdcch.v
rtl/equalizer/rfl_eq_recip_table.v
rtl/equalizer/rfl_eq_recip.v
rtl/equalizer/rfl_eq_lane.v
rtl/equalizer/rfl_eq_norm.v
rtl/equalizer/rfl_eq_rotate.v
rtl/equalizer/rfl_eq_terms.v
rtl/equalizer/rfl_eq_weights.v
rtl/equalizer/rfl_eq_combine.v
rtl/equalizer/rfl_eq_out.v
rtl/equalizer/rfl_equalizer.v
rtl/pss_search/rfl_pss_sine_rom.v
rtl/pss_search/rfl_pss_mixer.v
rtl/pss_search/rfl_pss_hb1.v
rtl/pss_search/rfl_pss_hb_coef.v
rtl/pss_search/rfl_pss_hb_engine.v
rtl/pss_search/rfl_pss_capture.v
rtl/pss_search/rfl_pss_replica_rom.v
rtl/pss_search/rfl_pss_corr.v
rtl/pss_search/rfl_pss_metric.v
rtl/pss_search/rfl_pss_peak.v
rtl/pss_search/rfl_pss_atan_rom.v
rtl/pss_search/rfl_pss_list.v
rtl/pss_search/rfl_pss_search.v
rtl/ssb_detect/rfl_ssb_mseq.v
rtl/ssb_detect/rfl_ssb_ramp_rom.v
rtl/ssb_detect/rfl_ssb_derot.v
rtl/ssb_detect/rfl_ssb_front.v
rtl/ssb_detect/rfl_ssb_stats.v
rtl/ssb_detect/rfl_ssb_smooth.v
rtl/ssb_detect/rfl_ssb_sss.v
rtl/ssb_detect/rfl_ssb_dmrs.v
rtl/ssb_detect/rfl_ssb_cordic.v
rtl/ssb_detect/rfl_ssb_div.v
rtl/ssb_detect/rfl_ssb_final.v
rtl/ssb_detect/rfl_ssb_cand.v
rtl/ssb_detect/rfl_ssb_sched.v
rtl/ssb_detect/rfl_ssb_seq.v
rtl/ssb_detect/rfl_ssb_pbch.v
rtl/ssb_detect/rfl_ssb_store.v
rtl/ssb_detect/rfl_ssb_meas.v
rtl/ssb_detect/rfl_ssb_detect.v
rtl/buffers/rfl_buffers_cstream.v
rtl/tracking/rfl_trk_cordic.v
rtl/tracking/rfl_trk_recip_rom.v
rtl/tracking/rfl_trk_meas.v
rtl/tracking/rfl_trk_loops.v
rtl/tracking/rfl_tracking.v
rtl/top/rfl_top.v
