rtl/fabric_tx/qtm_fabric_tx_checker.sv
rtl/fabric_tx/qtm_tx_table_checker.sv
rtl/fabric_tx/qtm_tx_node_checker.sv
rtl/fabric_tx/qtm_fabric_tx_bind.sv
