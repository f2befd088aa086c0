# Timing constraints of rfl_top and of each unit, times in ps

# Block clock, 460.8 MHz
set clk_period 2170
create_clock -name clk -period $clk_period [get_ports clk]

# Port groups
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Inputs are launched by flip-flops in the neighbouring blocks. The driver and
# the wiring across the SoC may take 30 % of the cycle (651 ps). The earliest
# change is the clock-to-q of the fastest flip-flop at the fast corner, about
# 34 ps, rounded down to 30 ps with no wire delay credited.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 30 -clock clk $data_inputs

# Outputs go to flip-flops in the neighbouring blocks. Their wiring, input
# logic and setup may take 30 % of the cycle. The minimum is the receiving
# flip-flop's hold time at the fast corner, up to about 30 ps, again with no
# wire delay credited.
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $data_outputs
set_output_delay -min -30 -clock clk $data_outputs

# Drive every input from a two-times buffer and load every output with four
# buffer inputs, so port slews and loads are not ideal
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
