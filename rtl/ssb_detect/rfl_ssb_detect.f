rtl/common/rfl_ram_1r1w.v
rtl/common/rfl_fifo.v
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
rtl/ssb_detect/rfl_ssb_meas.v
rtl/ssb_detect/rfl_ssb_detect.v
