# Unit port timing graph of tlr_top

set period 1875
set far -10000

foreach lib $::env(LIBS) {
  read_liberty $lib
}

# Link one module of the netlist as the design
proc read_design { top } {
  sta::clear_sta
  read_verilog $::env(NETLIST)
  link_design $top
}

proc bus_name { name } {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

# Group the data ports of the linked unit into buses
proc port_buses { ports } {
  set buses [dict create]
  foreach port $ports {
    set name [get_full_name $port]
    if { $name eq "clk" } {
      continue
    }
    dict lappend buses [bus_name $name] $port
  }
  return $buses
}

# Return the delay of the worst path, or an empty string when there is none
proc worst_delay { args } {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack {*}$args]
  if { [llength $paths] == 0 } {
    return ""
  }
  return [expr { $::period - [get_property [lindex $paths 0] slack] }]
}

proc format_delay { delay } {
  return [format %.1f $delay]
}

set out [open $::env(GRAPH) w]

# Record each unit instance and the top-level net on every pin
read_design tlr_top
set units {}
foreach instance [get_cells u_*] {
  set name [get_full_name $instance]
  set module [get_property $instance ref_name]
  lappend units $name $module
  puts $out "unit $name $module"
  foreach pin [get_pins $name/*] {
    set net [get_nets -of_objects $pin]
    set port [string range [get_full_name $pin] [string length $name/] end]
    if { $port eq "clk" } {
      continue
    }
    if { $net eq "" } {
      puts $out "pin $name [get_property $pin direction] $port -"
    } else {
      puts $out "pin $name [get_property $pin direction] $port [get_full_name $net]"
    }
  }
}
foreach port [get_ports *] {
  if { [get_full_name $port] ne "clk" } {
    puts $out "top [get_property $port direction] [get_full_name $port]"
  }
}
puts "budget_graph: [expr { [llength $units] / 2 }] units in tlr_top"

# Time each unit alone with its ports at the clock edge
foreach {name module} $units {
  read_design $module
  create_clock -name clk -period $period [get_ports clk]
  set_load 2.0 [all_outputs]
  set inputs [port_buses [all_inputs -no_clocks]]
  set outputs [port_buses [all_outputs]]

  # Measure register to output, with input paths pushed far back
  set_input_delay $far -clock clk [dict values $inputs]
  set_output_delay 0 -clock clk [all_outputs]
  dict for {bus ports} $outputs {
    set delay [worst_delay -to $ports]
    if { $delay ne "" && $delay >= 0 } {
      puts $out "reg_out $name $bus [format_delay $delay]"
    }
  }

  # Measure input to register, with output paths given a far deadline
  set_input_delay 0 -clock clk [dict values $inputs]
  set_output_delay $far -clock clk [all_outputs]
  dict for {bus ports} $inputs {
    set delay [worst_delay -from $ports]
    if { $delay ne "" && $delay >= 0 } {
      puts $out "in_reg $name $bus [format_delay $delay]"
    }
  }

  # Measure input to output through logic only
  set_output_delay 0 -clock clk [all_outputs]
  dict for {from from_ports} $inputs {
    dict for {to to_ports} $outputs {
      set delay [worst_delay -from $from_ports -to $to_ports]
      if { $delay ne "" } {
        puts $out "in_out $name $from $to [format_delay $delay]"
      }
    }
  }
  puts "budget_graph: $name ($module) timed, [dict size $inputs] input and [dict size $outputs] output buses"
}

close $out
