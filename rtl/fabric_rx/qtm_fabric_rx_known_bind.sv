// Bind the receive side handshake check

bind qtm_fabric_rx qtm_known_checker #(
    .Width(12)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        rx_tvalid,
        rx_tready,
        hdr.valid,
        hdr.ready,
        ack_out.valid,
        stage.hw_valid,
        stage.hw_ready,
        stage.slot_valid,
        stage.free_valid,
        stage.free_ready,
        evt.evt.valid,
        check.fatal
    })
);
