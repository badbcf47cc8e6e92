// Bind the read response path assertions

bind qtm_tx_drain qtm_tx_drain_checker #(
    .Depth(Depth)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid(drain.req_valid),
    .req_ready(drain.req_ready),
    .req_addr(drain.req_addr),
    .rsp_valid(drain.rsp_valid),
    .flight_read(flight_q[BufReadLatency-1].read),
    .count_q(count_q),
    .held_q(held_q),
    .pop(pop),
    .start(start_i),
    .busy(active_q),
    .job_take(job_take_o),
    .cancel(cancel_i),
    .newest_started(newest_started_q),
    .rd_active(rd_active_q),
    .free_release(free_release_q),
    .free_wait(free_wait_q)
);

bind qtm_tx_credit qtm_tx_credit_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .avail(credit.avail),
    .take(credit.take),
    .free_count(free_count_i),
    .reserved_q(reserved_q),
    .rsp_alloc(rsp_alloc_i),
    .rsp_release(rsp_release_i)
);

bind qtm_tx_rsp qtm_tx_rsp_checker u_rsp_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .replay_req_valid(replay.req_valid),
    .replay_req_ready(replay.req_ready),
    .replay_req_entry(replay.req_entry),
    .replay_done_valid(replay.done_valid),
    .replay_done_mine(replay.done_port == PortIndex),
    .done_hit(done_hit),
    .load_waiting(load_i && ent_wait_q[load_entry_i]),
    .nr_take(nr_take_i),
    .nr_valid(nr_valid_o),
    .job_take(job_take_i),
    .job_valid(job_valid_o),
    .nr_moved(nr_valid_q && nr_own_q && ent_move_i[nr_pkt_q.entry] && !own_down_i),
    .cp_moved(cp_valid_q && cp_own_q && !cp_orphan_q && ent_move_i[cp_pkt_q.entry] && !own_down_i)
);

bind qtm_tx_free_slots qtm_tx_free_slots_checker #(
    .Writes(Writes)
) u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_q(req_valid_q),
    .req_slot_q(req_slot_q),
    .free_q(free_q),
    .out_valid_q(out_valid_q),
    .out_slot_q(out_slot_q)
);

bind qtm_tx_replay_arb qtm_tx_replay_arb_checker u_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .tx0_valid(tx0.req_valid),
    .tx0_ready(tx0.req_ready),
    .tx0_port(tx0.req_port),
    .tx1_valid(tx1.req_valid),
    .tx1_ready(tx1.req_ready),
    .tx1_port(tx1.req_port),
    .cmp_valid(cmp.req_valid),
    .cmp_ready(cmp.req_ready),
    .cmp_port(cmp.req_port),
    .cmp_entry(cmp.req_entry),
    .cmp_addr(cmp.req_addr),
    .cmp_len(cmp.req_len)
);
