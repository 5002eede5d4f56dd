# ARGUMENTS
# The parameters come as one word of name=value pairs, the file list's -G lines
# being those of ask_top.
lassign $argv top parameters file_list sdc_file out_dir threads macros
if {[llength $macros] == 0} {
  error "no RAM macros given"
}

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# LIBRARIES
# The cell libraries come first because the first one sets the time unit (ps).
set cell_libs {}
foreach group {SIMPLE_RVT_SS_nldm_211120.lib.gz AO_RVT_SS_nldm_211120.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               SEQ_RVT_SS_nldm_220123.lib} {
  lappend cell_libs $lib_dir/asap7sc7p5t_$group
}
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R

# WIRES
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# SOURCES
set sources {}
set handle [open $file_list]
foreach line [split [read $handle] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]
      || [string match "-G*" $line]} {
    continue
  }
  lappend sources $line
}
close $handle
set options {}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
read_rtl -top $top {*}$options {*}$sources

# SETTINGS
set_thread_count $threads
set_design_rules -same_polarity -keep_tap_names
set_reset_inputs rst_n
set_clock_gating -off

# BUILD
read_sdc $sdc_file
synthesize -effort medium -stages $out_dir/stages

# REPORTS
report_results > $out_dir/synth_results.txt
report_cell_usage > $out_dir/synth_cells.txt
write_netlist $out_dir/synth.v
