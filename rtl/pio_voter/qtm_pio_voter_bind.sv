// PIO voter checker binding

bind qtm_pio_voter qtm_pio_voter_checker u_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .head_q     (head_q),
    .tail_q     (tail_q),
    .done_q     (done_q),
    .live       (live),
    .bad_q      (bad_q),
    .expired_q  (expired_q),
    .record     (record),
    .lead       (lead),
    .go         (go),
    .decision_a (decision_a),
    .op_valid_q (op_valid_q),
    .op_ready   (op_ready),
    .voteout_q  (voteout_q),
    .tx_valid   (tx_req.valid),
    .tx_ready   (tx_req.ready),
    .tx_req     (tx_req.req),
    .rdval_valid(rdval_op.valid),
    .rdval_ready(rdval_op.ready),
    .rdval      (rdval_op.op),
    .local_valid(local_reg.req_valid),
    .local_ready(local_reg.req_ready),
    .local_write(local_reg.req_write),
    .local_addr (local_reg.req_addr)
);
