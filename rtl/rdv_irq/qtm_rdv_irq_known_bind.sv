// Bind the rendezvous handshake check

bind qtm_rdv_irq qtm_known_checker #(
    .Width(14 + NumSlices)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        from_voter.valid,
        from_voter.ready,
        from_accept.valid,
        from_accept.ready,
        to_repl.valid,
        to_repl.ready,
        node_upd0.valid,
        node_upd0.ready,
        node_upd1.valid,
        node_upd1.ready,
        node_upd_sw.valid,
        node_upd_sw.ready,
        evt.evt.valid,
        check.fatal,
        irq_o
    })
);
