[options]
mode prove

[engines]
abc pdr

[script]
read_slang rfl_buffers_slots.v rfl_buffers_slots_formal.sv --top rfl_buffers_slots_formal
prep -top rfl_buffers_slots_formal
async2sync

[files]
rtl/include/rfl_defs.vh
rtl/buffers/rfl_buffers_slots.v
dv/formal/rfl_buffers_slots_formal.sv
