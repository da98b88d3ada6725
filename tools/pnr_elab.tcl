# usage, from the repository root: gatesyn tools/pnr_elab.tcl OUT_FILE NUM_ANT N_MAX IN_W
# writes the linked RTL with the units kept as modules of plain ports, which the
# unit-by-unit equivalence takes as its reference

lassign $argv out_file num_ant n_max in_w
set threads 2

source [file join [file dirname [info script]] synth_read.tcl]

set_keep_hierarchy -ports {*}$units
write_elaborated_rtl -keep_hier $out_file
