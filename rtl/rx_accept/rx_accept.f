rtl/rx_accept/qtm_rx_accept.sv
