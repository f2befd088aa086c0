-Idv/unit/common
dv/checkers/rfl_buffers_checker.sv
dv/checkers/rfl_buffers_bind.sv
dv/checkers/rfl_fifo_checker.sv
dv/checkers/rfl_fifo_bind.sv
dv/checkers/rfl_buffers_slots_checker.sv
dv/checkers/rfl_buffers_slots_bind.sv
dv/unit/buffers/tb_buffers.sv
