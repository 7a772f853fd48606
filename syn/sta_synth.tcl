# Slow-corner timing of the synthesized netlist

foreach lib [glob $::env(LIB_DIR)/*SS_nldm*.lib*] {
  read_liberty $lib
}
read_liberty $::env(LIB_DIR)/fakeram7_256x256.lib
read_liberty $::env(LIB_DIR)/fakeram7_256x32.lib
read_verilog $::env(NETLIST)
link_design tlr_top
read_sdc $::env(SDC)

# Exclude the reset net, which has no buffer tree before placement
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
puts "wns [sta::format_time [sta::worst_slack_cmd max] 1]"
puts "tns [sta::format_time [sta::total_negative_slack_cmd max] 1]"
