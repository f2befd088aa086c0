rtl/common/rfl_ram_sp.v
rtl/common/rfl_fifo.v
rtl/common/rfl_skid.v
rtl/buffers/rfl_buffers_rb.v
rtl/buffers/rfl_buffers_slots.v
rtl/buffers/rfl_buffers_analyzer.v
rtl/buffers/rfl_buffers_jobs.v
rtl/buffers/rfl_buffers_pdc.v
rtl/buffers/rfl_buffers_enum.v
rtl/buffers/rfl_buffers.v
