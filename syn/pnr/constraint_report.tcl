# Constraints as the timer holds them

# Read the port delays of a file written by write_sdc, as a dict from
# {direction pattern} to the {edge delay} pairs that it sets. The file is
# sourced in a safe interpreter in which every command but the two delay
# commands and the object queries does nothing, so that its Tcl quoting is
# read exactly as the timer wrote it.
proc read_port_delays {sdc_file} {
  set reader [interp create -safe]
  $reader eval {
    set delays {}
    proc unknown {args} {}
    proc get_ports {args} { return [list port [lsearch -all -inline -not -glob $args -*]] }
    proc get_clocks {args} { return [list clock $args] }
    proc get_pins {args} { return [list pin $args] }
    proc record_delay {command arguments} {
      global delays
      set edges {rise fall}
      set types {max min}
      set index 0
      while {$index < [llength $arguments] - 1} {
        set word [lindex $arguments $index]
        switch -- $word {
          -rise - -fall { set edges [list [string range $word 1 end]] }
          -max - -min { set types [list [string range $word 1 end]] }
          -clock - -reference_pin { incr index }
        }
        incr index
      }
      lassign [lindex $arguments end] kind patterns
      if {$kind ne "port"} {
        error "$command names no ports: [lindex $arguments end]"
      }
      foreach pattern [concat {*}$patterns] {
        foreach edge $edges {
          foreach type $types {
            dict lappend delays [list $command $pattern] [list $edge $type]
          }
        }
      }
    }
    proc set_input_delay {args} { record_delay input $args }
    proc set_output_delay {args} { record_delay output $args }
  }
  set handle [open $sdc_file]
  set text [read $handle]
  close $handle
  $reader eval $text
  set delays [$reader eval {set delays}]
  interp delete $reader
  return $delays
}

# Tell a cell or macro output that drives nothing, which the timer lists as an
# end point without a check although no path ends there (an unused sum output
# of a full adder, or an unused bit of a macro's read data)
proc drives_nothing {pin} {
  if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
    return 0
  }
  foreach net [get_nets -quiet -of_objects $pin] {
    if {[llength [get_ports -quiet -of_objects $net]] > 0} {
      return 0
    }
    foreach other [get_pins -quiet -of_objects $net] {
      if {[get_full_name $other] ne [get_full_name $pin]} {
        return 0
      }
    }
  }
  return 1
}

# Write the clock periods, the ports that lack a delay, and the end points
# that the timer has no setup or hold check for
proc report_constraints {path sdc_file} {
  set start [clock milliseconds]
  file delete $path
  set to_ps [expr {[sta::unit_scale time] * 1e12}]
  set lines {}

  # List each clock with its period and source ports
  set clock_ports {}
  foreach clock [all_clocks] {
    set sources {}
    foreach source [get_property $clock sources] {
      lappend sources [get_full_name $source]
      lappend clock_ports [get_full_name $source]
    }
    lappend lines [format "clock %s period_ps %.3f sources %s" [get_name $clock] \
      [expr {[get_property $clock period] * $to_ps}] [join $sources ,]]
  }
  lappend lines "clocks [llength [all_clocks]]"

  # Dump the constraints and take the port delays from them
  write_sdc $sdc_file
  set delays {}
  dict for {key pairs} [read_port_delays $sdc_file] {
    lassign $key direction pattern
    foreach port [get_ports -quiet $pattern] {
      dict lappend delays [list $direction [get_full_name $port]] {*}$pairs
    }
  }

  # Find the ports without a max or a min delay on either edge
  foreach direction {input output} ports [list [all_inputs] [all_outputs]] {
    set checked 0
    set missing {max {} min {}}
    foreach port $ports {
      set name [get_full_name $port]
      if {$direction eq "input" && $name in $clock_ports} {
        continue
      }
      incr checked
      set pairs {}
      if {[dict exists $delays [list $direction $name]]} {
        set pairs [dict get $delays [list $direction $name]]
      }
      foreach type {max min} {
        foreach edge {rise fall} {
          if {[list $edge $type] ni $pairs} {
            dict lappend missing $type $name
            break
          }
        }
      }
    }
    lappend lines "${direction}_ports $checked"
    foreach type {max min} {
      lappend lines "${direction}_without_${type} [llength [dict get $missing $type]]"
      foreach name [dict get $missing $type] {
        lappend lines "${direction}_lacks_${type} $name"
      }
    }
  }

  # Count the end points whose worst setup or hold slack is unbounded
  set endpoints 0
  set untimed {setup {} hold {}}
  set unloaded {}
  foreach pin [sta::endpoints] {
    incr endpoints
    set no_setup [expr {[string toupper [get_property $pin slack_max]] in {INF -INF}}]
    set no_hold [expr {[string toupper [get_property $pin slack_min]] in {INF -INF}}]
    if {($no_setup || $no_hold) && [drives_nothing $pin]} {
      lappend unloaded [get_full_name $pin]
      continue
    }
    if {$no_setup} {
      dict lappend untimed setup [get_full_name $pin]
    }
    if {$no_hold} {
      dict lappend untimed hold [get_full_name $pin]
    }
  }
  lappend lines "endpoints $endpoints"
  lappend lines "endpoints_unloaded [llength $unloaded]"
  foreach name $unloaded {
    lappend lines "endpoint_unloaded $name"
  }
  foreach check {setup hold} {
    lappend lines "endpoints_without_${check} [llength [dict get $untimed $check]]"
    foreach name [dict get $untimed $check] {
      lappend lines "endpoint_lacks_${check} $name"
    }
  }

  # Ask the timer's own check as well, which skips constant ports
  set timer_check [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints]
  lappend lines "timer_check_setup [expr {$timer_check ? "pass" : "fail"}]"

  set handle [open $path w]
  puts $handle [join $lines \n]
  close $handle
  puts [format "constraint report: %d clocks, %d ports, %d end points, %.2f s" [llength [all_clocks]] \
    [expr {[llength [all_inputs]] + [llength [all_outputs]]}] $endpoints \
    [expr {([clock milliseconds] - $start) / 1000.0}]]
}
