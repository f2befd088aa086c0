rtl/common/rfl_fifo.v
rtl/ingress/rfl_ingress_sine_rom.v
rtl/ingress/rfl_ingress_dc.v
rtl/ingress/rfl_ingress_nco.v
rtl/ingress/rfl_ingress_cmul.v
rtl/ingress/rfl_ingress_power.v
rtl/ingress/rfl_ingress_gain.v
rtl/ingress/rfl_ingress.v
rtl/symbol_timing/rfl_symbol_timing_cpc.v
rtl/symbol_timing/rfl_symbol_timing.v
dv/checkers/rfl_ingress_checker.sv
dv/checkers/rfl_ingress_bind.sv
dv/checkers/rfl_ingress_nco_checker.sv
dv/checkers/rfl_ingress_nco_bind.sv
dv/checkers/rfl_symbol_timing_checker.sv
dv/checkers/rfl_symbol_timing_bind.sv
dv/checkers/rfl_tracking_checker.sv
dv/checkers/rfl_tracking_bind.sv
dv/unit/tracking/tb_tracking.sv
