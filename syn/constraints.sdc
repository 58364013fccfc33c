current_design $::env(DESIGN_NAME)

# CLOCK
# 480 MHz, in the picoseconds of the ASAP7 libraries
set clock_period 2083
create_clock -name core_clock -period $clock_period [get_ports clk_i]

# PORT BUDGETS
# The neighbours launch and capture on flops of the same clock and keep 30% of
# the period each. The minimum input delay covers the clock insertion delay
# and clock-to-output time of the launching flop, which the ideal clock at
# the port leaves out. The negative minimum output delay is the hold time of
# the capturing flop.
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock core_clock -max [expr {0.30 * $clock_period}] $inputs
set_input_delay -clock core_clock -min [expr {0.10 * $clock_period}] $inputs
set_output_delay -clock core_clock -max [expr {0.30 * $clock_period}] $outputs
set_output_delay -clock core_clock -min -20 $outputs

# PORT DRIVE AND LOAD
# Each input is driven by a BUFx2 of the neighbour, and each output drives
# four BUFx2 input pins (0.51 fF each) and about 2 fF of wire.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4.0 $outputs
