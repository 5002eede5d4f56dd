# CLOCK
set clock_period 3215
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# The framers, the MAC and the control bus launch and capture in flops of their
# own, so a fifth of the period is left to them at every port. The minimum
# delays stand for a neighbour's fastest clock-to-output (50 ps) at inputs and
# its hold time (20 ps) at outputs.
set data_inputs [all_inputs -no_clocks]
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# RESET
# Until the reset tree is built, rst_n reaches every flop's reset pin through
# one unbuffered net, so the paths to those pins are cut. Its paths to data pins
# stay timed. Layout sets ASK_TIME_RESET=1 after clock tree synthesis to time
# recovery as well.
if {![info exists ::env(ASK_TIME_RESET)] || $::env(ASK_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
