// Acceptance assertions bound in

bind qtm_rx_accept qtm_rx_accept_checker u_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hdr0_valid      (hdr0.valid),
    .hdr0_ready      (hdr0.ready),
    .hdr1_valid      (hdr1.valid),
    .hdr1_ready      (hdr1.ready),
    .sweep_done      (sweep_done_q),
    .lookup_req      (lookup.req_valid),
    .lookup_ready    (lookup.ready),
    .lookup_rsp_valid(lookup.rsp_valid),
    .judge_valid     (judge_valid),
    .ack0_valid      (ack0.valid),
    .ack0_ready      (ack0.ready),
    .ack1_valid      (ack1.valid),
    .ack1_ready      (ack1.ready),
    .op_valid        (op.valid),
    .op_ready        (op.ready),
    .op_len          (op.op.len),
    .table_we        (table_we),
    .w_valid         (w_valid_q),
    .rails           (check.rails)
);
