// Bind the transmit side assertions

bind qtm_fabric_tx qtm_fabric_tx_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .freeze_i(freeze_i),
    .tx_tvalid(tx_tvalid),
    .tx_tready(tx_tready),
    .tx_tdata(tx_tdata),
    .tx_tkeep(tx_tkeep),
    .tx_tlast(tx_tlast),
    .beat_valid(beat_valid),
    .advance(advance),
    .beat_first(beat.first),
    .beat_last(beat.last),
    .ack_req_valid(ack_req.valid),
    .ack_req_ready(ack_req.ready),
    .handoff_valid(handoff_out.valid),
    .handoff_ready(handoff_out.ready),
    .handoff_pkt(handoff_out.pkt)
);

bind qtm_tx_table qtm_tx_table_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ent_state_q(ent_state_q),
    .free_count_q(free_count_q),
    .np_load(np_load),
    .alloc_entry_q(alloc_entry_q),
    .expire_hits(expire_hits),
    .ent_lane_q(ent_lane_q),
    .retry_overflow(retry_overflow),
    .upd_overflow(u_report.upd_overflow),
    .evt_overflow(u_report.evt_overflow),
    .c1_read_fail(c1_read_fail),
    .k2_fail_report(k2_fail_report),
    .dp_read_fail(dp_read_fail),
    .reap_read_fail(reap_read_fail),
    .sent_valid_i(sent_valid_i),
    .sent_entry_i(sent_entry_i),
    .np_valid_q(np_valid_q),
    .np_entry(np_pkt_q.entry),
    .ent_state_d(ent_state_d),
    .alloc_entry_d(alloc_entry_d),
    .c1_entry_q(c1_entry_q),
    .c1_select_q(c1_select_q),
    .c1_valid_q(c1_valid_q),
    .c1_retries_q(c1_retries_q),
    .c1_other_q(c1_other_q),
    .c1_retries_now(ent_retries_q[c1_entry_q]),
    .c1_other_now(ent_other_q[c1_entry_q])
);

bind qtm_tx_node qtm_tx_node_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hold_count_q(hold_count_q),
    .b_push(b_push),
    .b_pop(b_pop),
    .done_overflow(done_overflow),
    .txq0_valid(txq0.valid),
    .txq0_ready(txq0.ready),
    .txq0_seq(txq0.seq),
    .txq0_req(txq0.req),
    .txq1_valid(txq1.valid),
    .txq1_ready(txq1.ready),
    .txq1_seq(txq1.seq),
    .txq1_req(txq1.req)
);
