# Synthesis of the voter and its checkers at the ASAP7 slow corner

set root [pwd]
set out $root/build/faultsim/syn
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

# Read the standard cells
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}

# Keep registers in their own polarity, so that nets keep the meaning of the RTL
set_design_rules -same_polarity

# Read the boundary and the hub constraints
set_thread_count 2
read_rtl -top qtm_voter_fs {*}[read_list $root/faultsim/voter_fs.f]
read_sdc $root/syn/constraints.sdc
synthesize
report_results > $out/results.txt
report_design_area > $out/area.txt
report_cell_usage -flat > $out/cells.txt
report_checks -group_path_count 10 > $out/paths.txt
write_netlist -flat -paths -noattr $out/qtm_voter_fs.v
