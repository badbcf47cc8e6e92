# Layout timing constraints, 450 MHz at the slow corner (ASAP7 times in ps)

set clock_period 2222
set io_max [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk_i]

# Hold is launched and captured on the same edge, so the jitter in the 60 ps
# setup figure does not apply to it. Keep 20 ps for skew between the launch
# and capture branches of the tree that the corners do not model.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# A neighbour's register drives each input. Its earliest data is the
# clock-to-Q of the smallest flip-flop at the fast corner (about 34 ps at a
# light load) and 5 ps of wire.
set input_min 40

# A neighbour's register captures each output. Its hold time at the fast
# corner is up to 15 ps for clock and data transitions up to 40 ps, and the
# wire is given no credit. A hold time enters as a negative minimum delay.
set output_min -15

# The reset comes from the integrator's synchronizer and reaches each unit
# through buffer trees outside the hub and at its top, which no unit layout
# holds. Give them 40% of the period, more than a neighbour's register.
set reset_max [expr {$clock_period * 0.4}]

# The synchronizer is a register like a neighbour's, and the top tree gets no
# credit, because a unit may hang on its first stage. Take the same 40 ps.
set reset_min 40

# Collect the data inputs
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}

# Constrain every data port at both ends of the window
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Constrain the reset as a data input
set_input_delay -max $reset_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_min -clock clk [get_ports rst_ni]
