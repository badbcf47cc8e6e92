// Interrupt unit checker binding

bind qtm_rdv_irq qtm_rdv_irq_checker u_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .out_valid   (out_valid_q),
    .out_ready   (to_repl.ready),
    .out_op      (out_op_q),
    .out_ring    (out_ring_q),
    .in_ready    (from_accept.ready),
    .ring_mask   (regs.ring_mask),
    .alloc       (alloc_q),
    .prod        (prod_q),
    .cons        (cons_q),
    .comp        (comp_q),
    .done        (ring.done),
    .live        (member.live),
    .joining     (member.joining),
    .irq         (irq_q),
    .proposal_we (regs.proposal_we),
    .round_busy  (regs.round_busy),
    .block_active(block_active_q),
    .inserted    (take_lost || take_done || take_event),
    .block_taken (take_block),
    .held_first  (hold_inserts),
    .passed      (take_accept && insert_waiting),
    .overdue     (overdue)
);
