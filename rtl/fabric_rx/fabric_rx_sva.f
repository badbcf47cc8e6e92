rtl/fabric_rx/qtm_fabric_rx_checker.sv
rtl/fabric_rx/qtm_fabric_rx_bind.sv
rtl/fabric_rx/qtm_rx_stage_checker.sv
rtl/fabric_rx/qtm_rx_stage_bind.sv
rtl/fabric_rx/qtm_fabric_rx_known_bind.sv
