rtl/buf/qtm_buf_bank.sv
rtl/buf/qtm_buf_alloc.sv
rtl/buf/qtm_buf.sv
