# Delay on the nets between units of the flat tlr_top

# Name the unit of a pin from its instance path (u_rx/...), or nothing for a
# top-level port or a cell that the flow added
proc pin_unit { name } {
  if { [regexp {^(u_[a-z]+)/} $name -> unit] } {
    return $unit
  }
  return ""
}

# Split a path at its unit boundaries. Each crossing runs from the last pin of
# one unit, the output of its last cell, to the first pin of the next unit, so
# its delay holds the wire and any buffer the flow put between them.
proc path_crossings { path } {
  set crossings {}
  set last_unit ""
  set last_pin ""
  set last_arrival 0.0
  foreach point [get_property $path points] {
    set name [get_full_name [get_property $point pin]]
    set unit [pin_unit $name]
    if { $unit eq "" } {
      continue
    }
    set arrival [get_property $point arrival]
    if { $last_unit ne "" && $unit ne $last_unit } {
      lappend crossings [list $last_pin $name [expr { $arrival - $last_arrival }]]
    }
    set last_unit $unit
    set last_pin $name
    set last_arrival $arrival
  }
  return $crossings
}

# Find the unit cell output that drives a net, looking back through the
# flow's one-input cells (buffers and inverters). Return the pin name and the
# number of inverters passed, or no pin for a port or other logic.
proc net_driver { net } {
  global net_drivers
  set key [$net getName]
  if { [dict exists $net_drivers $key] } {
    return [dict get $net_drivers $key]
  }
  dict set net_drivers $key {"" 0}
  set driver {"" 0}
  foreach iterm [$net getITerms] {
    if { ![$iterm isOutputSignal] } {
      continue
    }
    set inst [$iterm getInst]
    set name [$inst getName]/[[$iterm getMTerm] getName]
    if { [pin_unit $name] ne "" } {
      set driver [list $name 0]
      break
    }
    set inputs {}
    foreach input [$inst getITerms] {
      if { [$input isInputSignal] && [$input getNet] ne "NULL" } {
        lappend inputs [$input getNet]
      }
    }
    if { [llength $inputs] == 1 } {
      lassign [net_driver [lindex $inputs 0]] pin inversions
      if { [string match INV* [[$inst getMaster] getName]] } {
        incr inversions
      }
      set driver [list $pin $inversions]
    }
    break
  }
  dict set net_drivers $key $driver
  return $driver
}

# Look up one timing pin by name. A whole list of names with escaped brackets
# in their instance path is not matched, so the pins are found one by one.
proc timing_pin { name } {
  global crossings_file
  set pin [get_pins -quiet $name]
  if { $pin eq "" } {
    puts "corners: FAIL, no timing pin for $name"
    close $crossings_file
    exit 1
  }
  return $pin
}

# Tell an arrival time from the infinite one of a pin that no path reaches
proc timed { arrival } {
  return [expr { [string is double -strict $arrival] && abs($arrival) < 1e20 }]
}

set crossings_file [open $::env(REPORTS_DIR)/$crossings_name w]
set block [ord::get_db_block]

# Count the cells of each unit and those the flow added
set unit_cells [dict create]
foreach inst [$block getInsts] {
  set unit [pin_unit [$inst getName]/]
  if { $unit eq "" } {
    set unit flow
  }
  dict incr unit_cells $unit
}
dict for {unit count} $unit_cells {
  puts $crossings_file "cells $unit $count"
}
puts "corners: cells by unit: $unit_cells"

# Collect the unit input pins that a net from another unit reaches
set net_drivers [dict create]
set crossings {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] ne "SIGNAL" } {
    continue
  }
  lassign [net_driver $net] driver inversions
  set source [pin_unit $driver]
  if { $source eq "" } {
    continue
  }
  foreach iterm [$net getITerms] {
    if { ![$iterm isInputSignal] } {
      continue
    }
    set inst [$iterm getInst]
    set unit [pin_unit [$inst getName]/]
    if { $unit ne "" && $unit ne $source } {
      lappend crossings [list $driver [$inst getName]/[[$iterm getMTerm] getName] $inversions]
    }
  }
}
puts $crossings_file "crossing_pins [llength $crossings]"
puts "corners: [llength $crossings] unit input pins driven from another unit"
if { [llength $crossings] == 0 } {
  puts "corners: FAIL, no net between units found in the flat netlist"
  close $crossings_file
  exit 1
}

# Measure every crossing from the latest arrivals at its two ends, matching
# rise to rise, or rise to fall behind an odd number of inverters, and give
# the worst setup slack of the paths through it
set through {}
set unconstrained 0
foreach crossing $crossings {
  lassign $crossing out_name in_name inversions
  set out_pin [timing_pin $out_name]
  set in_pin [timing_pin $in_name]
  lappend through $in_pin
  set edges {rise rise fall fall}
  if { $inversions % 2 } {
    set edges {rise fall fall rise}
  }
  set delay ""
  foreach {out_edge in_edge} $edges {
    set out_arrival [get_property $out_pin arrival_max_$out_edge]
    set in_arrival [get_property $in_pin arrival_max_$in_edge]
    if { ![timed $out_arrival] || ![timed $in_arrival] } {
      continue
    }
    set edge_delay [expr { $in_arrival - $out_arrival }]
    if { $delay eq "" || $edge_delay > $delay } {
      set delay $edge_delay
    }
  }
  set out_name [get_full_name $out_pin]
  set in_name [get_full_name $in_pin]
  set slack [get_property $in_pin slack_max]
  if { $delay eq "" || ![timed $slack] } {
    incr unconstrained
    puts $crossings_file "net $out_name $in_name none none"
  } else {
    puts $crossings_file [format "net %s %s %.1f %.1f" $out_name $in_name $delay $slack]
  }
}
puts "corners: [expr { [llength $crossings] - $unconstrained }] crossings measured,\
  $unconstrained on no timed path"

# Report the worst paths through a net between units, with each crossing. The
# worst of them start at the rst_n port, so the worst paths that a register
# launches are reported as well.
set setup_paths 100
if { [info exists ::env(CROSSING_PATHS)] } {
  set setup_paths $::env(CROSSING_PATHS)
}
set registers [all_registers -clock_pins]
set checks [list setup max $setup_paths {} hold min 10 {} \
  register_setup max $setup_paths [list -from $registers]]
foreach corner $::env(CORNERS) {
  foreach {check delay count from} $checks {
    set paths [find_timing_paths -scenes $corner -path_delay $delay {*}$from \
      -through $through -sort_by_slack -group_path_count $count -endpoint_path_count 1]
    if { [llength $paths] == 0 } {
      puts "corners: FAIL, no $check path between units at $corner"
      close $crossings_file
      exit 1
    }
    set worst [format %.1f [get_property [lindex $paths 0] slack]]
    set rank 0
    foreach path $paths {
      incr rank
      set slack [format %.1f [get_property $path slack]]
      set from [get_full_name [get_property $path startpoint]]
      set to [get_full_name [get_property $path endpoint]]
      puts $crossings_file "path $corner $check $rank $slack $from $to"
      foreach crossing [path_crossings $path] {
        lassign $crossing out_pin in_pin crossing_delay
        puts $crossings_file [format "crossing %s %s %d %s %s %.1f" \
          $corner $check $rank $out_pin $in_pin $crossing_delay]
      }
    }
    puts "corners: $corner $check, [llength $paths] paths between units, worst $worst ps"
  }
}
close $crossings_file
