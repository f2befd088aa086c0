rtl/common/rfl_fifo.v
rtl/chest/rfl_chest_pdcch_walk.v
rtl/chest/rfl_chest_pdcch_dp.v
rtl/chest/rfl_chest_pdcch_noise.v
rtl/chest/rfl_chest_pdcch.v
