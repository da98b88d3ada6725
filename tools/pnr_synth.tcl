# usage, from the repository root: gatesyn tools/pnr_synth.tcl OUT_DIR NUM_ANT N_MAX IN_W

lassign $argv out_dir num_ant n_max in_w
file mkdir $out_dir

set threads [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 3}]

source [file join [file dirname [info script]] synth_read.tcl]

# units keep their ports, so that each can be laid out alone
set_keep_hierarchy -ports {*}$units
set_reset_inputs rst_n
set_design_rules -same_polarity
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}

# the figures of the estimate for OpenROAD's layout
set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}

read_sdc syn/lgn_cofdm_rx.sdc

synthesize -effort medium -goal balanced -stages $out_dir/stages

report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
write_netlist $out_dir/lgn_build.v
