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

# The reset is not buffered before placement, so it is left untimed.
set_false_path -from [get_ports rst_ni]
