dv/checkers/rfl_buffers_checker.sv
dv/checkers/rfl_buffers_bind.sv
dv/unit/buffers/tb_buffers.sv
