# Clock and port constraints for tlr_top

current_design tlr_top

# Set one clock at 533 MHz (ASAP7 units are picoseconds)
set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]

# Budget 30% of the period outside the block on every port
set io_max [expr {$clk_period * 0.30}]
set io_min 20

# Measure port delays from a register clock pin, as in the unit budget. The
# packer, PHY and APB flops sit on the same clock tree as the block's own, so a
# budget taken from the ideal edge would ask for the whole insertion delay in
# hold buffers on every input.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
set_input_delay -max $io_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $io_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $io_min -clock clk -reference_pin $reference [all_outputs]

set_load 2.0 [all_outputs]
