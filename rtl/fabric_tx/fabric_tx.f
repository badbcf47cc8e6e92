rtl/fabric_tx/qtm_tx_pkg.sv
rtl/fabric_tx/qtm_tx_handoff_if.sv
rtl/fabric_tx/qtm_tx_fifo.sv
rtl/fabric_tx/qtm_tx_node.sv
rtl/fabric_tx/qtm_tx_report.sv
rtl/fabric_tx/qtm_tx_ack.sv
rtl/fabric_tx/qtm_tx_entries.sv
rtl/fabric_tx/qtm_tx_intake.sv
rtl/fabric_tx/qtm_tx_store.sv
rtl/fabric_tx/qtm_tx_queue.sv
rtl/fabric_tx/qtm_tx_link.sv
rtl/fabric_tx/qtm_tx_hold.sv
rtl/fabric_tx/qtm_tx_action.sv
rtl/fabric_tx/qtm_tx_alloc.sv
rtl/fabric_tx/qtm_tx_timer.sv
rtl/fabric_tx/qtm_tx_round.sv
rtl/fabric_tx/qtm_tx_order.sv
rtl/fabric_tx/qtm_tx_retire.sv
rtl/fabric_tx/qtm_tx_peer.sv
rtl/fabric_tx/qtm_tx_notify.sv
rtl/fabric_tx/qtm_tx_free_slots.sv
rtl/fabric_tx/qtm_tx_rsp.sv
rtl/fabric_tx/qtm_tx_credit.sv
rtl/fabric_tx/qtm_tx_drain.sv
rtl/fabric_tx/qtm_tx_sched.sv
rtl/fabric_tx/qtm_tx_table.sv
rtl/fabric_tx/qtm_tx_builder.sv
rtl/fabric_tx/qtm_tx_crc.sv
rtl/fabric_tx/qtm_tx_gate.sv
rtl/fabric_tx/qtm_tx_out.sv
rtl/fabric_tx/qtm_fabric_tx.sv
rtl/fabric_tx/qtm_tx_replay_arb.sv
