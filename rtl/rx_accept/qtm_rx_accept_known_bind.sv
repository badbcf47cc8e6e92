// Bind the acceptance handshake check

bind qtm_rx_accept qtm_known_checker #(
    .Width(20)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        hdr0.valid,
        hdr0.ready,
        hdr1.valid,
        hdr1.ready,
        lookup.req_valid,
        lookup.ready,
        lookup.rsp_valid,
        ack0.valid,
        ack0.ready,
        ack1.valid,
        ack1.ready,
        op.valid,
        op.ready,
        rsp.valid,
        slot.alloc_valid,
        slot.alloc_ready,
        slot.free_valid,
        rd_open.valid,
        evt.evt.valid,
        check.fatal
    })
);
