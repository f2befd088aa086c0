-f dv/model/model.f
-f dv/checkers/checkers.f
-Idv/tb
dv/tb/rfl_tb_if.sv
dv/tb/rfl_tb_pkg.sv
dv/tb/rfl_tb_cover.sv
dv/tb/tb_top.sv
