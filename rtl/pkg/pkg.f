rtl/pkg/qtm_pkg.sv
rtl/pkg/qtm_pio_op_if.sv
rtl/pkg/qtm_rdval_if.sv
rtl/pkg/qtm_tx_req_if.sv
rtl/pkg/qtm_txq_if.sv
rtl/pkg/qtm_node_upd_if.sv
rtl/pkg/qtm_ack_req_if.sv
rtl/pkg/qtm_ack_rx_if.sv
rtl/pkg/qtm_rx_hdr_if.sv
rtl/pkg/qtm_inb_op_if.sv
rtl/pkg/qtm_rdrsp_if.sv
rtl/pkg/qtm_buf_if.sv
rtl/pkg/qtm_slot_if.sv
rtl/pkg/qtm_memw_if.sv
rtl/pkg/qtm_memr_if.sv
rtl/pkg/qtm_member_if.sv
rtl/pkg/qtm_voteout_if.sv
rtl/pkg/qtm_evt_if.sv
rtl/pkg/qtm_check_if.sv
rtl/pkg/qtm_slice_ctl_if.sv
rtl/pkg/qtm_local_if.sv
rtl/pkg/qtm_acc_prog_if.sv
rtl/pkg/qtm_member_ctl_if.sv
rtl/pkg/qtm_rd_open_if.sv
rtl/pkg/qtm_fetch_if.sv
rtl/pkg/qtm_rd_credit_if.sv
rtl/pkg/qtm_replay_if.sv
rtl/pkg/qtm_ring_if.sv
rtl/pkg/qtm_port_ctl_if.sv
