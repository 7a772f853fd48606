# Clock and port budget for one unit of tlr_top

current_design $::env(DESIGN_NAME)

# Set one clock at 533 MHz (ASAP7 units are picoseconds)
set clk_period 1875
create_clock -name clk -period $clk_period [get_ports clk]

# Give each port its own budget from the table written by make budget, and the
# fastest neighbour a 20 ps clock-to-output
source $::env(TLR_ROOT)/syn/unit_budget.tcl
set io_min 20

# Measure port delays from a clock pin of this unit. The neighbour's flops hang
# on the same clock tree as ours, so their launch is as late as our capture, and
# a budget taken from the ideal edge would ask for hold buffers on every input.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# Look up one port's maximum delay, failing on a port the table lacks
proc port_budget { direction port } {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  set key $::env(DESIGN_NAME),$direction,$name
  if { ![info exists ::unit_budget($key)] } {
    error "unit.sdc: no budget for $key, run make budget"
  }
  return $::unit_budget($key)
}

# Apply the budget to every port but the clock
set inputs [delete_from_list [all_inputs -no_clocks] [get_ports clk]]
foreach port $inputs {
  set_input_delay -max [port_budget input $port] -clock clk -reference_pin $reference $port
}
set_input_delay -min $io_min -clock clk -reference_pin $reference $inputs
foreach port [all_outputs] {
  set_output_delay -max [port_budget output $port] -clock clk -reference_pin $reference $port
}
set_output_delay -min $io_min -clock clk -reference_pin $reference [all_outputs]

set_load 2.0 [all_outputs]
