# usage, from the repository root: gatesyn tools/synth.tcl OUT_DIR NUM_ANT N_MAX IN_W [balanced|speed]

lassign $argv out_dir num_ant n_max in_w goal
if {$goal eq ""} {
  set goal balanced
}
file mkdir $out_dir

set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 8}]

source [file join [file dirname [info script]] synth_read.tcl]

set_keep_hierarchy {*}$units
set_reset_inputs rst_n
set_design_rules -same_polarity
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}

read_sdc syn/lgn_cofdm_rx.sdc

synthesize -effort medium -goal $goal -removed $out_dir/removed.rpt

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 40 > $out_dir/estimate.rpt
report_wns -as_given > $out_dir/wns.rpt
report_tns -as_given > $out_dir/tns.rpt
report_checks -as_given -path_count 1 > $out_dir/worst_path.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt

# worst path and failing endpoints of each unit, from the endpoint list
report_checks -as_given -path_count 1000000 -format end > $out_dir/all_endpoints.rpt
set worst [dict create]
set failing [dict create]
set endpoint_file [open $out_dir/all_endpoints.rpt r]
foreach line [split [read $endpoint_file] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> pin slack start]} {
    continue
  }
  if {![regexp {^u_rx\.(?:g_[a-z_0-9]+\[[0-9]+\]\.)?(u_[a-z_0-9]+)/} $pin -> unit]} {
    set unit ports
  }
  if {![dict exists $worst $unit]} {
    dict set worst $unit [list $pin $slack]
    dict set failing $unit 0
  }
  if {$slack < 0} {
    dict incr failing $unit
  }
}
close $endpoint_file

set summary [open $out_dir/unit_slack.rpt w]
puts $summary [format "%-22s %10s %8s  %s" unit slack failing endpoint]
dict for {unit entry} $worst {
  lassign $entry pin slack
  puts $summary [format "%-22s %10s %8d  %s" $unit $slack [dict get $failing $unit] $pin]
}
close $summary

file delete $out_dir/unit_paths.rpt
dict for {unit entry} $worst {
  set pin [lindex $entry 0]
  if {$unit eq "ports"} {
    set end_point [get_ports -quiet $pin]
  } else {
    set end_point [get_pins -quiet $pin]
  }
  report_checks -as_given -path_count 1 -to $end_point >> $out_dir/unit_paths.rpt
}

# failing endpoints grouped by unit, start register and end register (bit
# indices dropped), each with the largest fan-out on its worst path
proc register_group {pin} {
  regsub {\$_[A-Z0-9_]+_/[A-Z_]+$} $pin {} name
  regsub {/[A-Z_]+$} $name {} name
  regsub -all {\[[0-9]+\](?=$|\.|/)} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set groups [dict create]
set group_order {}
set endpoint_file [open $out_dir/all_endpoints.rpt r]
foreach line [split [read $endpoint_file] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> pin slack start]} {
    continue
  }
  if {$slack >= 0} {
    continue
  }
  if {![regexp {^u_rx\.(?:g_[a-z_0-9]+\[[0-9]+\]\.)?(u_[a-z_0-9]+)/} $pin -> unit]} {
    set unit ports
  }
  set key [list $unit [register_group $start] [register_group $pin]]
  if {![dict exists $groups $key]} {
    dict set groups $key [list $pin $slack 0]
    lappend group_order $key
  }
  lassign [dict get $groups $key] first_pin worst count
  dict set groups $key [list $first_pin $worst [expr {$count + 1}]]
}
close $endpoint_file

set summary [open $out_dir/failing_groups.rpt w]
puts $summary [format "%9s %6s %7s %9s  %-20s %s" slack count fanout delay unit "start -> end"]
foreach key $group_order {
  lassign $key unit start end
  lassign [dict get $groups $key] pin slack count
  if {$unit eq "ports"} {
    set end_point [get_ports -quiet $pin]
  } else {
    set end_point [get_pins -quiet $pin]
  }
  report_checks -as_given -path_count 1 -to $end_point > $out_dir/group_path.tmp
  set path_file [open $out_dir/group_path.tmp r]
  set fanout 0
  set delay 0
  foreach line [split [read $path_file] "\n"] {
    if {[regexp {^\s+([0-9.]+)\s+[0-9.]+\s+[v^]\s+([0-9]+)\s} $line -> stage_delay stage_fanout]
        && $stage_fanout > $fanout} {
      set fanout $stage_fanout
      set delay $stage_delay
    }
  }
  close $path_file
  puts $summary [format "%9s %6d %7d %9s  %-20s %s -> %s" $slack $count $fanout $delay $unit $start $end]
}
close $summary
file delete $out_dir/group_path.tmp

write_netlist $out_dir/lgn_build.v
