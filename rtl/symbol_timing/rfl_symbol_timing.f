rtl/symbol_timing/rfl_symbol_timing.v
