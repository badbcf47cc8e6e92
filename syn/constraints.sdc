# Hub timing constraints, 450 MHz at the slow corner (ASAP7 times in ps)

set clock_period 2222
set input_max [expr {$clock_period * 0.25}]
set output_max [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks clk]

# Constrain the data ports
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The reset comes from the integrator's synchronizer, a register like a
# neighbour's, and its tree inside the hub is synthesized and timed here, so it
# gets the same window as the other data inputs. The unit layouts give it more,
# because the hub's tree lies outside each unit.
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
