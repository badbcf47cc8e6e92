// Bind the transmit side handshake check

bind qtm_fabric_tx qtm_known_checker #(
    .Width(32)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        tx_tvalid,
        tx_tready,
        txq.valid,
        txq.ready,
        ack_req.valid,
        ack_req.ready,
        ack_in0.valid,
        ack_in1.valid,
        upd.valid,
        upd.ready,
        pio_fail.valid,
        drain.req_valid,
        drain.req_ready,
        drain.rsp_valid,
        slot.alloc_valid,
        slot.alloc_ready,
        slot.free_valid,
        replay.req_valid,
        replay.req_ready,
        replay.done_valid,
        handoff_out.valid,
        handoff_out.ready,
        handoff_out.sent_valid,
        handoff_out.done_valid,
        handoff_out.upd_valid,
        handoff_in.valid,
        handoff_in.ready,
        handoff_in.sent_valid,
        handoff_in.done_valid,
        handoff_in.upd_valid,
        evt.evt.valid,
        check.fatal
    })
);
