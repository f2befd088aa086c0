dv/checkers/rfl_ingress_checker.sv
dv/checkers/rfl_ingress_bind.sv
dv/checkers/rfl_ingress_nco_checker.sv
dv/checkers/rfl_ingress_nco_bind.sv
dv/unit/ingress/tb_ingress.sv
