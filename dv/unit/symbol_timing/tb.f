dv/checkers/rfl_symbol_timing_checker.sv
dv/checkers/rfl_symbol_timing_bind.sv
dv/unit/symbol_timing/tb_symbol_timing.sv
