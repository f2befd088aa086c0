dv/checkers/rfl_control_checker.sv
dv/checkers/rfl_control_bind.sv
dv/checkers/rfl_fifo_checker.sv
dv/checkers/rfl_fifo_bind.sv
dv/checkers/rfl_control_jobs_checker.sv
dv/checkers/rfl_control_jobs_bind.sv
dv/unit/control/control_model_pkg.sv
dv/unit/control/tb_control_pkg.sv
-Idv/unit/control
-Idv/unit/common
dv/unit/control/tb_control.sv
