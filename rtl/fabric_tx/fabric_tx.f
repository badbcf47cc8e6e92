rtl/fabric_tx/qtm_tx_pkg.sv
rtl/fabric_tx/qtm_tx_handoff_if.sv
rtl/fabric_tx/qtm_tx_fifo.sv
rtl/fabric_tx/qtm_tx_node.sv
rtl/fabric_tx/qtm_tx_report.sv
rtl/fabric_tx/qtm_tx_ack.sv
rtl/fabric_tx/qtm_tx_credit.sv
rtl/fabric_tx/qtm_tx_drain.sv
rtl/fabric_tx/qtm_tx_table.sv
rtl/fabric_tx/qtm_tx_builder.sv
rtl/fabric_tx/qtm_tx_crc.sv
rtl/fabric_tx/qtm_tx_out.sv
rtl/fabric_tx/qtm_fabric_tx.sv
