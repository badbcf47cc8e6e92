rtl/rx_accept/qtm_rx_accept_checker.sv
rtl/rx_accept/qtm_rx_accept_bind.sv
rtl/rx_accept/qtm_rx_accept_proof_checker.sv
rtl/rx_accept/qtm_rx_accept_known_bind.sv
