rtl/slice_port/qtm_slice_pio_checker.sv
rtl/slice_port/qtm_slice_mem_checker.sv
rtl/slice_port/qtm_slice_port_bind.sv
rtl/slice_port/qtm_slice_port_known_bind.sv
