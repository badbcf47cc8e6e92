# Synthesis of the hub at the ASAP7 slow corner

# The first word picks the run: flat (the area figure) or hier (the table by unit)
set mode [expr {[llength $argv] > 0 ? [lindex $argv 0] : "flat"}]
if {$mode ni {flat hier}} {
  error "synth.tcl: unknown run $mode, expected flat or hier"
}
set root [pwd]
set out [expr {$mode eq "flat" ? "$root/build/syn" : "$root/build/syn/hier"}]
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

# Read the design and the constraints; the machine is shared, so four threads at most
set threads 4
if {[info exists ::env(QTM_SYNTH_THREADS)]} {
  set threads [expr {min($::env(QTM_SYNTH_THREADS), 4)}]
}
set_thread_count $threads
if {$mode eq "hier"} {
  set_keep_hierarchy -all -across
}
read_rtl -top qtm_top {*}[read_list $root/rtl/qtm.f]
read_sdc $root/syn/constraints.sdc

synthesize -removed $out/registers.txt
report_results > $out/results.txt
report_design_area > $out/area.txt
if {$mode eq "flat"} {
  report_cell_usage -flat > $out/cells.txt
} else {
  report_cell_usage > $out/cells.txt
}
report_checks -group_path_count 10 > $out/paths.txt
write_netlist $out/qtm_top.v
