# CLOCK
set clock_period 3215
create_clock -name clk -period $clock_period [get_ports clk]

# PORT BUDGETS
# A unit's ports face other units of the top, which launch and capture in flops
# of their own. Each side of a unit boundary gets a fifth of the period, as the
# top gives its neighbours. The minimum delays stand for a fast clock-to-output
# (50 ps) at inputs and a hold time (20 ps) at outputs.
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
# Until placement buffers it, rst_n reaches every reset pin through one net, so
# recovery is not timed before the clock tree is built. The clock tree step
# removes this exception (pnr/reset_recovery.tcl), and the later steps time
# recovery with the reset tree and the propagated clock. The paths from rst_n to
# data pins are timed throughout.
if {![info exists ::env(ASK_TIME_RESET)] || $::env(ASK_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_n] -to [all_registers -async_pins]
}
