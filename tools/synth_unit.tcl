# Synthesis of one unit at the ASAP7 slow corner

# Arguments: the unit's module and the folder for its reports
if {[llength $argv] != 2} {
  error "synth_unit.tcl: expected a module name and an output folder"
}
lassign $argv top out
set root [pwd]
file mkdir $out
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Collect the sources of a file list, following nested lists
proc read_list {path} {
  set files {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [lindex [split $line "#"] 0]]
    if {$line eq ""} { continue }
    if {[string match "-f *" $line]} {
      set files [concat $files [read_list [string trim [string range $line 3 end]]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# Read the standard cells, then the macros
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
set handle [open $root/syn/macros.txt]
foreach line [split [read $handle] "\n"] {
  set line [string trim [lindex [split $line "#"] 0]]
  if {$line ne ""} { read_liberty $lib_dir/$line.lib }
}
close $handle

# Keep every module so that the unit's parts can be read off, as the hub's table by unit does
set threads 2
if {[info exists ::env(QTM_SYNTH_THREADS)]} {
  set threads [expr {min($::env(QTM_SYNTH_THREADS), 4)}]
}
set_thread_count $threads
set_keep_hierarchy -all -across
read_rtl -top $top {*}[read_list $root/rtl/qtm.f]
read_sdc $root/syn/constraints.sdc

synthesize
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage > $out/cells.txt
report_checks -group_path_count 10 > $out/paths.txt

# Paths between registers, which the input delays of a unit alone do not reach
report_checks -from [all_registers -clock_pins] -group_path_count 10 > $out/paths_internal.txt

# Paths between the pins that QTM_PATH_FROM and QTM_PATH_TO match, when both are set
if {[info exists ::env(QTM_PATH_FROM)] && [info exists ::env(QTM_PATH_TO)]} {
  set from_pins [get_pins -hierarchical $::env(QTM_PATH_FROM)]
  set to_pins [get_pins -hierarchical $::env(QTM_PATH_TO)]
  if {[llength $from_pins] == 0 || [llength $to_pins] == 0} {
    error "synth_unit.tcl: QTM_PATH_FROM or QTM_PATH_TO matches no pin"
  }
  report_checks -from $from_pins -to $to_pins -group_path_count 10 > $out/paths_between.txt
} else {
  file delete -force $out/paths_between.txt
}
write_netlist $out/$top.v
