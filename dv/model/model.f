-Idv/model
dv/model/rfl_model_pkg.sv
