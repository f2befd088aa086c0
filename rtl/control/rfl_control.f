rtl/common/rfl_fifo.v
rtl/control/rfl_control_pdregs.v
rtl/control/rfl_control_stage.v
rtl/control/rfl_control_status.v
rtl/control/rfl_control_jobs.v
rtl/control/rfl_control_ssb.v
rtl/control/rfl_control_trk.v
rtl/control/rfl_control.v
