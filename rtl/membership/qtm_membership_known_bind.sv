// Bind the membership handshake check

bind qtm_membership qtm_known_checker #(
    .Width(4)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        evt.evt.valid,
        check.fatal,
        ctl.live_we,
        ctl.probation_we
    })
);
