rtl/common/rfl_fifo.v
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
