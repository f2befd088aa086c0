rtl/common/rfl_fifo.v
rtl/ingress/rfl_ingress_sine_rom.v
rtl/ingress/rfl_ingress_dc.v
rtl/ingress/rfl_ingress_nco.v
rtl/ingress/rfl_ingress_cmul.v
rtl/ingress/rfl_ingress_power.v
rtl/ingress/rfl_ingress_gain.v
rtl/ingress/rfl_ingress.v
