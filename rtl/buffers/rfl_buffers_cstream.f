rtl/common/rfl_fifo.v
rtl/buffers/rfl_buffers_cstream.v
