# Layout timing constraints, 450 MHz at the slow corner (ASAP7 times in ps)

set clock_period 2222
set io_max [expr {$clock_period * 0.25}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks clk]

# Collect the data inputs
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}

# Constrain every data port at both ends of the window
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The reset is not buffered before placement, so it is left untimed.
set_false_path -from [get_ports rst_ni]
