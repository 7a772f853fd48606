# Routed timing per corner

source $::env(SCRIPTS_DIR)/load.tcl

# Time the global-routed layout when TIMING_STAGE is grt, for a run whose
# detailed routing did not finish. Its parasitics are estimated from the
# global routes, so the figures are not sign-off figures.
set stage final
if { [info exists ::env(TIMING_STAGE)] } {
  set stage $::env(TIMING_STAGE)
}
if { $stage ni {final grt} } {
  puts "corners: FAIL, unknown TIMING_STAGE $stage, use final or grt"
  exit 1
}
if { $stage eq "grt" } {
  load_design 5_1_grt.odb 5_1_grt.sdc
} else {
  load_design 6_final.odb 6_final.sdc
}

# Time against the committed constraints rather than the flow's copy of them,
# so that a layout made on an earlier port budget table is judged by the
# current one
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]

# Checksum the constraints, so that the table script can tell a summary timed
# against other constraints from one timed against the committed ones
proc file_crc { path } {
  set channel [open $path rb]
  set data [read $channel]
  close $channel
  return [format %08x [zlib crc32 $data]]
}
set constraint_files [list $::env(SDC_FILE)]
if { $::env(DESIGN_NAME) ne "tlr_top" } {
  lappend constraint_files $::env(TLR_ROOT)/syn/unit_budget.tcl
}

if { $stage eq "grt" } {
  estimate_parasitics -global_routing
  set summary_name 7_corners_grt.txt
  set paths_stem 7_paths_grt
  set crossings_name 7_crossings_grt.txt
} else {
  # Read the extracted parasitics
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    puts "corners: FAIL, no parasitics at $spef"
    exit 1
  }
  read_spef $spef
  set summary_name 7_corners.txt
  set paths_stem 7_paths
  set crossings_name 7_crossings.txt
}

# Report setup and hold on each corner alone
set summary [open $::env(REPORTS_DIR)/$summary_name w]
foreach path $constraint_files {
  puts $summary "constraints [file tail $path] [file_crc $path]"
}
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  set setup_ws [sta::format_time [sta::worst_slack_scene $scene max] 1]
  set setup_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene max] 1]
  set hold_ws [sta::format_time [sta::worst_slack_scene $scene min] 1]
  set hold_tns [sta::format_time [sta::total_negative_slack_scene_cmd $scene min] 1]
  puts $summary "corner $corner setup_ws $setup_ws setup_tns $setup_tns hold_ws $hold_ws hold_tns $hold_tns"
  puts "corners: $corner setup $setup_ws ps (tns $setup_tns), hold $hold_ws ps (tns $hold_tns)"

  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -fields {slew cap fanout} -format full_clock_expanded -digits 1 \
      > $::env(REPORTS_DIR)/${paths_stem}_${corner}_${delay}.rpt
  }
}

# Count signal nets that have pins to join but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $summary "unrouted $unrouted"
puts "corners: $unrouted unrouted nets"

# Measure the nets between units of the flat top
if { $::env(DESIGN_NAME) eq "tlr_top" } {
  source $::env(TLR_ROOT)/syn/sta_crossings.tcl
}
close $summary
