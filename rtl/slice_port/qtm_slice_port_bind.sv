// Slice port checker binding

bind qtm_slice_pio qtm_slice_pio_checker u_checker (.*);
bind qtm_slice_mem qtm_slice_mem_checker u_checker (.*);
