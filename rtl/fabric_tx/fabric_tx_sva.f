rtl/fabric_tx/qtm_fabric_tx_checker.sv
rtl/fabric_tx/qtm_tx_table_checker.sv
rtl/fabric_tx/qtm_tx_queue_checker.sv
rtl/fabric_tx/qtm_tx_node_checker.sv
rtl/fabric_tx/qtm_fabric_tx_bind.sv
rtl/fabric_tx/qtm_tx_drain_checker.sv
rtl/fabric_tx/qtm_tx_credit_checker.sv
rtl/fabric_tx/qtm_tx_ack_checker.sv
rtl/fabric_tx/qtm_tx_rsp_checker.sv
rtl/fabric_tx/qtm_tx_free_slots_checker.sv
rtl/fabric_tx/qtm_tx_replay_arb_checker.sv
rtl/fabric_tx/qtm_tx_fetch_checker.sv
rtl/fabric_tx/qtm_tx_read_bind.sv
rtl/fabric_tx/qtm_tx_alloc_proof_checker.sv
rtl/fabric_tx/qtm_tx_entries_proof_checker.sv
rtl/fabric_tx/qtm_tx_ack_once_proof_checker.sv
rtl/fabric_tx/qtm_tx_timer_checker.sv
rtl/fabric_tx/qtm_fabric_tx_known_bind.sv
