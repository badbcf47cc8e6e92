// PIO voter input checker binding

bind qtm_pio_voter qtm_pio_voter_input_checker u_input_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .valid(port_valid),
    .valid_b(port_valid_b),
    .live(member.live),
    .live_n(member.live_n),
    .probation(member.probation),
    .probation_n(member.probation_n),
    .halt(halt_i),
    .halt_b(halt_b_i),
    .join_hold(join_hold_i),
    .join_hold_b(join_hold_b_i),
    .cfg_error_a(cfg_error_a),
    .cfg_error_b(cfg_error_b),
    .tx_ready(tx_req.ready),
    .tx_ready_b(tx_ready_b_i),
    .local_ready(local_reg.req_ready),
    .local_ready_b(local_ready_b_i),
    .rdval_ready(rdval_op.ready),
    .rdval_ready_b(rdval_ready_b_i),
    .rsp_valid({fail2.valid, fail1.valid, fail0.valid, fabric_rsp.valid}),
    .rsp_odd({
      ^{fail2.seq, fail2.tag, fail2.parity},
      ^{fail1.seq, fail1.tag, fail1.parity},
      ^{fail0.seq, fail0.tag, fail0.parity},
      ^{
        fabric_rsp.node,
        fabric_rsp.seq,
        fabric_rsp.tag,
        fabric_rsp.len,
        fabric_rsp.data,
        fabric_rsp.err,
        fabric_rsp.parity
      }
    }),
    .done_valid(tx_req.done_valid),
    .done_odd(^{tx_req.done_seq, tx_req.done_tag, tx_done_parity_i})
);
