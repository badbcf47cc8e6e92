// Replicator checker binding

bind qtm_replicator qtm_replicator_checker u_checker (
    .*,
    .stage_has_slot(stage_ctl_q.has_slot),
    .stage_slot(stage_ctl_q.slot),
    .alloc_valid(slot.alloc_valid),
    .alloc_ready(slot.alloc_ready)
);
