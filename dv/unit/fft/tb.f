dv/checkers/rfl_fft_checker.sv
dv/checkers/rfl_fft_bind.sv
dv/unit/fft/tb_fft_ref_pkg.sv
dv/unit/fft/tb_fft.sv
