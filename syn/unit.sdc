# Clock and port budget for one unit of tlr_top

current_design $::env(DESIGN_NAME)

# Set one clock at 533 MHz (ASAP7 units are picoseconds)
set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]

# Give each side of a unit-to-unit path 30% of the period, and the fastest
# neighbour a 20 ps clock-to-output
set io_max [expr {$clk_period * 0.30}]
set io_min 20

# Measure port delays from a clock pin of this unit. The neighbour's flops hang
# on the same clock tree as ours, so their launch is as late as our capture, and
# a budget taken from the ideal edge would ask for hold buffers on every input.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Apply the budget to every port but the clock
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set_input_delay -max $io_max -clock clk -reference_pin $reference $inputs
set_input_delay -min $io_min -clock clk -reference_pin $reference $inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $reference [all_outputs]

set_load 2.0 [all_outputs]
