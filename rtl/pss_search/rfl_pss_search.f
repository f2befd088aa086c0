rtl/common/rfl_ram_1r1w.v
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
