+incdir+dv/unit/equalizer
dv/checkers/rfl_equalizer_checker.sv
dv/checkers/rfl_equalizer_bind.sv
dv/unit/equalizer/tb_equalizer.sv
