dv/checkers/rfl_ssb_detect_checker.sv
dv/checkers/rfl_ssb_detect_bind.sv
dv/checkers/rfl_buffers_cstream_checker.sv
dv/checkers/rfl_buffers_cstream_bind.sv
-Idv/model
dv/model/rfl_model_pkg.sv
rtl/seqgen/rfl_seqgen.v
rtl/buffers/rfl_buffers_cstream.v
dv/unit/ssb_detect/tb_ssb_detect.sv
