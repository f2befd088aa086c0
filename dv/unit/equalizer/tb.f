+incdir+dv/unit/equalizer
+incdir+dv/unit/common
dv/checkers/rfl_equalizer_checker.sv
dv/checkers/rfl_equalizer_bind.sv
dv/unit/equalizer/tb_equalizer.sv
