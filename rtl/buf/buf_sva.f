rtl/buf/qtm_buf_checker.sv
rtl/buf/qtm_buf_bind.sv
rtl/buf/qtm_buf_alloc_checker.sv
rtl/buf/qtm_buf_alloc_bind.sv
rtl/buf/qtm_buf_known_bind.sv
