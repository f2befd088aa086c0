[options]
mode prove

[engines]
abc pdr

[script]
read_slang rfl_fifo.v rfl_control_status.v rfl_control_jobs.v rfl_control_jobs_formal.sv --top rfl_control_jobs_formal
prep -top rfl_control_jobs_formal
async2sync

[files]
rtl/include/rfl_defs.vh
rtl/common/rfl_fifo.v
rtl/control/rfl_control_status.v
rtl/control/rfl_control_jobs.v
dv/formal/rfl_control_jobs_formal.sv
