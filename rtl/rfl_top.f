rtl/common/rfl_reset_sync.v
rtl/common/rfl_ram_sp.v
rtl/common/rfl_ram_1r1w.v
rtl/common/rfl_fifo.v
rtl/common/rfl_skid.v
rtl/top/rfl_top.v
