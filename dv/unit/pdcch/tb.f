-Idv/unit/common
dv/checkers/rfl_chest_pdcch_checker.sv
dv/checkers/rfl_chest_pdcch_bind.sv
dv/unit/pdcch/tb_pdcch.sv
