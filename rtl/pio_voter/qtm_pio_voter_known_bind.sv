// Bind the voter handshake check

bind qtm_pio_voter qtm_known_checker #(
    .Width(21)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        slice0_op.valid,
        slice0_op.ready,
        slice1_op.valid,
        slice1_op.ready,
        slice2_op.valid,
        slice2_op.ready,
        tx_req.valid,
        tx_req.ready,
        tx_req.done_valid,
        local_reg.req_valid,
        local_reg.req_ready,
        local_reg.rsp_valid,
        rdval_op.valid,
        rdval_op.ready,
        fabric_rsp.valid,
        fail0.valid,
        fail1.valid,
        fail2.valid,
        evt.evt.valid,
        check.fatal,
        decided_o
    })
);
