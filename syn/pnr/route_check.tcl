# Routed-net check after detailed routing

set report $::env(REPORTS_DIR)/5_route_nets.rpt
set block [ord::get_db_block]

# Count signal nets with two or more pins and no wire
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getTermCount] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    lappend unrouted [$net getName]
  }
}

# Ask the router whether every pin is joined, which also finds an open inside a wire
set routed [design_is_routed -verbose]

set handle [open $report w]
puts $handle "signal_nets $signal_nets"
puts $handle "unrouted_nets [llength $unrouted]"
puts $handle "design_is_routed $routed"
foreach name $unrouted {
  puts $handle "unrouted $name"
}
close $handle
puts "route check: $signal_nets signal nets, [llength $unrouted] without a wire, routed $routed"
