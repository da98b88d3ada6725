# sourced by synth.tcl and pnr_synth.tcl, which set out_dir, num_ant, n_max, in_w and threads

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set cell_lib $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set sram_dir $pdk/sg13g2_sram

# macros that lgn_ram_macro can place
set macros {
  RM_IHPSG13_1P_64x64_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist
  RM_IHPSG13_1P_512x64_c2_bm_bist
  RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_1P_256x32_c2_bm_bist
  RM_IHPSG13_1P_512x32_c2_bm_bist
  RM_IHPSG13_1P_1024x32_c2_bm_bist
  RM_IHPSG13_1P_256x16_c2_bm_bist
  RM_IHPSG13_1P_512x16_c2_bm_bist
  RM_IHPSG13_1P_1024x16_c2_bm_bist
}

# units of lgn_cofdm_rx, kept apart in the netlist
set units {
  lgn_reset_sync lgn_regs lgn_input_pair lgn_agc lgn_sample_buffer
  lgn_burst_arbiter lgn_preamble_detector lgn_freq_recovery lgn_fft
  lgn_symbol_buffer lgn_pilot_estimator lgn_reestimator lgn_header_decoder
  lgn_output lgn_lock_supervisor lgn_level_step lgn_sequencer
}

set_thread_count $threads

# standard cells first, as they set the units
read_liberty -dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2} $cell_lib
foreach macro $macros {
  read_liberty $sram_dir/lib/${macro}_slow_1p08V_125C.lib
}
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef -library $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach macro $macros {
  read_lef -library $sram_dir/lef/${macro}.lef
}

# sources in file list order; the macro models share the cells' names, so
# the Liberty cells stand in for them and their bodies are not built
set sources {}
set list_file [open rtl/lgn.f r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file
lappend sources syn/lgn_build.sv

read_rtl -top lgn_build -ignore_assertions \
  -parameter NUM_ANT=$num_ant -parameter N_MAX=$n_max -parameter IN_W=$in_w \
  {*}$sources
