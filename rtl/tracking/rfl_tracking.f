rtl/common/rfl_ram_1r1w.v
rtl/tracking/rfl_trk_cordic.v
rtl/tracking/rfl_trk_recip_rom.v
rtl/tracking/rfl_trk_meas.v
rtl/tracking/rfl_trk_loops.v
rtl/tracking/rfl_tracking.v
