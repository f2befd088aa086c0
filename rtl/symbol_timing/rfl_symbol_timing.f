rtl/common/rfl_ram_1r1w.v
rtl/symbol_timing/rfl_symbol_timing_cpc.v
rtl/symbol_timing/rfl_symbol_timing.v
