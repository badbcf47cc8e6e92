// Voter majority checker binding

bind qtm_pio_voter qtm_pio_majority_checker u_majority_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .check_enable (1'b1),
    .enable_i    (cfg_i.enable),
    .halt_i      (halt_i),
    .port_valid  ({slice2_op.valid, slice1_op.valid, slice0_op.valid}),
    .port_ready  ({slice2_op.ready, slice1_op.ready, slice0_op.ready}),
    .port_op     ({slice2_op.op, slice1_op.op, slice0_op.op}),
    .execute     (decided_o),
    .executed_op (decided_op_o),
    .live        (member.live),
    .joining     (member.joining),
    .probation   (member.probation),
    .voteout_req (voteout.req),
    .voteout_halt(voteout.halt)
);
