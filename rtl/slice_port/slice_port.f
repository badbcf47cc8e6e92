rtl/slice_port/qtm_slice_timer.sv
rtl/slice_port/qtm_slice_pio.sv
rtl/slice_port/qtm_slice_mem.sv
rtl/slice_port/qtm_slice_port.sv
