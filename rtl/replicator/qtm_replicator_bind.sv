// Replicator checker binding

bind qtm_replicator qtm_replicator_checker u_checker (
    .*,
    .stage_has_slot(stage_ctl_q.has_slot),
    .stage_is_read(stage_ctl_q.kind == qtm_pkg::INB_READ),
    .stage_slot(stage_ctl_q.slot),
    .alloc_valid(slot.alloc_valid),
    .alloc_ready(slot.alloc_ready),
    .buf_req_valid(buf_port.req_valid),
    .buf_req_ready(buf_port.req_ready),
    .buf_req_write(buf_port.req_write),
    .buf_req_addr(buf_port.req_addr),
    .buf_req_wdata(buf_port.req_wdata),
    .buf_req_wpar(buf_port.req_wpar)
);
