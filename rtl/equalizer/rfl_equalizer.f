rtl/common/rfl_fifo.v
rtl/equalizer/rfl_eq_recip_table.v
rtl/equalizer/rfl_eq_recip.v
rtl/equalizer/rfl_eq_out.v
rtl/equalizer/rfl_equalizer.v
