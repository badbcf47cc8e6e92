# Hub timing constraints, 450 MHz at the slow corner (ASAP7 times in ps)

set clock_period 2222
set input_max [expr {$clock_period * 0.25}]
set output_max [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks clk]

# Time data pins only; the reset is unbuffered before placement
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
set_false_path -from [get_ports rst_ni]
