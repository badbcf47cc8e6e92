// PIO voter input checker binding

bind qtm_pio_voter qtm_pio_voter_input_checker u_input_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid      (port_valid),
    .valid_b    (port_valid_b),
    .live       (member.live),
    .live_n     (member.live_n),
    .probation  (member.probation),
    .probation_n(member.probation_n),
    .halt       (halt_i),
    .halt_b     (halt_b_i),
    .join_hold  (join_hold_i),
    .join_hold_b(join_hold_b_i),
    .cfg_error_a(cfg_error_a),
    .cfg_error_b(cfg_error_b)
);
