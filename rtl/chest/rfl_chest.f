rtl/common/rfl_ram_sp.v
rtl/common/rfl_ram_1r1w.v
rtl/common/rfl_fifo.v
rtl/chest/rfl_chest_seg.v
rtl/chest/rfl_chest_ls.v
rtl/chest/rfl_chest_fir.v
rtl/chest/rfl_chest_smooth.v
rtl/chest/rfl_chest_noise.v
rtl/chest/rfl_chest_interp.v
rtl/chest/rfl_chest_rotate.v
rtl/chest/rfl_chest_track.v
rtl/chest/rfl_chest.v
