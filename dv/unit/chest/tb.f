-Idv/unit/common
dv/checkers/rfl_chest_checker.sv
dv/checkers/rfl_chest_bind.sv
dv/unit/chest/tb_chest.sv
