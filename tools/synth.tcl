# ARGUMENTS
lassign $argv file_list sdc_file out_dir threads macros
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

# WIRES
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $platform/lef/$macro.lef
}
flow_source $platform/setRC.tcl

# SOURCES
set sources {}
set parameters {}
set handle [open $file_list]
foreach line [split [read $handle] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "-G*" $line]} {
    lappend parameters -parameter [string range $line 2 end]
  } else {
    lappend sources $line
  }
}
close $handle

# UNIT BORDERS
# Every module keeps its place in the hierarchy, but logic is still optimised across the
# borders and only then grouped into the modules, so that the unit report can name the unit of
# every cell without the cost of hard borders in timing.
set_keep_hierarchy -all -across
read_rtl -top ask_top {*}$parameters {*}$sources

# SETTINGS
set_thread_count $threads
set_design_rules -same_polarity
set_reset_inputs rst_n

# Buffer nets that reach 16 or more register or macro pins here rather than
# leave them to layout, so the report does not time a bank address driving 64
# macros as one unbuffered net.
set_layout_estimate -figures {pin_trees 16}

# BUILD
read_sdc $sdc_file
synthesize -effort medium

# REPORTS
report_results > $out_dir/results.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 500 -slack_max 0 > $out_dir/failing.txt
report_checks -path_count 5000 -format end > $out_dir/endpoints.txt
report_checks -from [get_ports rst_n] -path_count 5 > $out_dir/reset_paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_self_check > $out_dir/self_check.txt

# UNIT REPORT
# A cell belongs to the unit named by the first level of its path. Cells without one, and the
# frame timer's, are top-level glue. Port instances (g_port[n].u_ing) add up under one unit.
set flop_patterns {DFF* ASYNC_DFF* DHL* DLL* SDF* ICG*}
set unit_names {ing cls pol buf qm sch dem map dba tl csr stat top}
foreach unit $unit_names {
  set unit_cells($unit) 0
  set unit_flops($unit) 0
  set unit_macros($unit) 0
  set unit_area($unit) 0.0
}
set macro_counts [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash < 0} {
    set unit top
  } else {
    set unit [regsub {^u_} [regsub {^g_port\[[0-9]+\]\.} [string range $name 0 [expr {$slash - 1}]] {}] {}]
    if {$unit eq "timer"} {
      set unit top
    }
  }
  if {![info exists unit_cells($unit)]} {
    error "unit report: cell $name is in no known unit"
  }
  set ref [get_property $cell ref_name]
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
  if {[get_property $cell is_macro] || [string match fake* $ref]} {
    incr unit_macros($unit)
    dict incr macro_counts "$unit $ref"
  } else {
    foreach pattern $flop_patterns {
      if {[string match $pattern $ref]} {
        incr unit_flops($unit)
        break
      }
    }
  }
}
set handle [open $out_dir/units.txt w]
puts $handle [format "%-6s %10s %10s %8s %14s" unit cells flops macros area]
foreach unit $unit_names {
  puts $handle [format "%-6s %10d %10d %8d %14.1f" $unit $unit_cells($unit) $unit_flops($unit) \
                  $unit_macros($unit) $unit_area($unit)]
}
puts $handle ""
foreach key [lsort [dict keys $macro_counts]] {
  puts $handle [format "macro %-6s %-22s %6d" {*}$key [dict get $macro_counts $key]]
}
close $handle
write_netlist -flat -paths $out_dir/ask_top.v
