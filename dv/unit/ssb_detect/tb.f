-Idv/model
dv/model/rfl_model_pkg.sv
rtl/seqgen/rfl_seqgen_jump_table.v
rtl/seqgen/rfl_seqgen.v
rtl/common/rfl_fifo.v
rtl/buffers/rfl_buffers_cstream.v
dv/unit/ssb_detect/tb_ssb_detect.sv
