source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/signoff.txt w]

# worst slack of each check at each corner
foreach corner $::env(CORNERS) {
  puts $out [format "setup_%s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "hold_%s %.3f" $corner [worst_slack -min -corner $corner]]
}

# nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted_nets $unrouted"
puts $out "nets [llength [[ord::get_db_block] getNets]]"

# violations left by the detailed router
set violations 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc [open $drc_file r]
  foreach line [split [read $drc] "\n"] {
    if {[string match "violation type*" $line]} {
      incr violations
    }
  }
  close $drc
} else {
  set violations missing
}

# the router's own last count must agree with its report, because a report
# in another format would count no violation at all
set logged missing
set route_log $::env(LOG_DIR)/5_2_route.log
if {[file exists $route_log]} {
  set log [open $route_log r]
  foreach line [split [read $log] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> logged
  }
  close $log
}
if {$violations eq $logged} {
  puts $out "route_drc $violations"
} else {
  puts $out "route_drc report_${violations}_log_${logged}"
}

# every instance reaches the supply pins of the grid
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    puts $out "power_grid_$net open"
  } else {
    puts $out "power_grid_$net connected"
  }
}

puts $out "stdcells [llength [[ord::get_db_block] getInsts]]"
close $out

# worst paths at each corner for the record
foreach corner $::env(CORNERS) {
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
