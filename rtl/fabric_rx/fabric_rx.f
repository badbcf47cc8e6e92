rtl/fabric_rx/qtm_rx_stage_if.sv
rtl/fabric_rx/qtm_fabric_rx.sv
rtl/fabric_rx/qtm_rx_stage.sv
