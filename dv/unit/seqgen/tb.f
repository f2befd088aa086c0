-Idv/unit/common
dv/checkers/rfl_seqgen_checker.sv
dv/checkers/rfl_seqgen_bind.sv
dv/unit/seqgen/tb_seqgen.sv
