dv/checkers/rfl_control_checker.sv
dv/checkers/rfl_control_bind.sv
dv/checkers/rfl_ingress_checker.sv
dv/checkers/rfl_ingress_bind.sv
dv/checkers/rfl_ingress_nco_checker.sv
dv/checkers/rfl_ingress_nco_bind.sv
dv/checkers/rfl_symbol_timing_checker.sv
dv/checkers/rfl_symbol_timing_bind.sv
dv/checkers/rfl_fft_checker.sv
dv/checkers/rfl_fft_bind.sv
dv/checkers/rfl_buffers_checker.sv
dv/checkers/rfl_buffers_bind.sv
dv/checkers/rfl_seqgen_checker.sv
dv/checkers/rfl_seqgen_bind.sv
dv/checkers/rfl_chest_checker.sv
dv/checkers/rfl_chest_bind.sv
dv/checkers/rfl_chest_pdcch_checker.sv
dv/checkers/rfl_chest_pdcch_bind.sv
dv/checkers/rfl_equalizer_checker.sv
dv/checkers/rfl_equalizer_bind.sv
dv/checkers/rfl_pss_search_checker.sv
dv/checkers/rfl_pss_search_bind.sv
dv/checkers/rfl_ssb_detect_checker.sv
dv/checkers/rfl_ssb_detect_bind.sv
dv/checkers/rfl_buffers_cstream_checker.sv
dv/checkers/rfl_buffers_cstream_bind.sv
dv/checkers/rfl_tracking_checker.sv
dv/checkers/rfl_tracking_bind.sv
dv/checkers/rfl_fifo_checker.sv
dv/checkers/rfl_fifo_bind.sv
dv/checkers/rfl_control_jobs_checker.sv
dv/checkers/rfl_control_jobs_bind.sv
dv/checkers/rfl_buffers_slots_checker.sv
dv/checkers/rfl_buffers_slots_bind.sv
