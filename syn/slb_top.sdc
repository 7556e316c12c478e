# asap7 times are in picoseconds
set clk_period 2083
set clk_port [get_ports clk]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# port budgets
set in_max [expr {0.20 * $clk_period}]
set in_min 40
set out_max [expr {0.20 * $clk_period}]
set out_min -20

set inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay -max $in_max -clock clk $inputs
set_input_delay -min $in_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# neighbour's driver and load
# Every input is driven by a BUFx2, the small buffer that the buffer, MAC or
# scheduler partition places at its own output, so the input budget is spent on
# a real slew into this block's fan-out. Every output drives 5 fF, four gate
# inputs of about 0.6 fF and 15 um of signal wire at 0.17 fF a micron.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 5 [all_outputs]

# rst_n asserts asynchronously and is released through the two-flop
# synchronizer, so no path from the port is timed
set_false_path -from [get_ports rst_n]

# The synchronized reset reaches the reset pins of every register through one
# unbuffered net until placement builds its tree, so until then only the data
# pins are timed. The layout lifts this exception before the clock tree is built.
set_false_path -to [all_registers -async_pins]
