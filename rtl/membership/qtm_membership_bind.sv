// Membership checker binding

bind qtm_membership qtm_membership_checker u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable       (cfg_i.enable),
    .allow_simplex(cfg_i.allow_simplex),
    .live_we      (ctl.live_we),
    .request      (request),
    .live         (live_q),
    .joining      (member.joining),
    .committed    (join_committed),
    .halt         (halt_q),
    .evt          (evt_q)
);
