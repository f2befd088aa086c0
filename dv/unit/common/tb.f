rtl/common/rfl_ram_sp.v
rtl/common/rfl_ram_1r1w.v
dv/unit/common/rfl_ram_sp_tester.sv
dv/unit/common/rfl_ram_1r1w_tester.sv
dv/unit/common/tb_ram.sv
