// Bind the cover points to the hub

bind qtm_top qtm_cover u_cover (
    .live_i             (member.live),
    .joining_i          (member.joining),
    .probation_i        (member.probation),
    .decided_i          (voter_decided),
    .decided_op_i       (voter_decided_op),
    .member_evt_i       (evt_member.evt),
    .voter_evt_i        (evt_voter.evt),
    .accept_evt_i       (evt_accept.evt),
    .ring_evt_i         (evt_rdv.evt),
    .verdict_go_i       (u_read_cmp.u_verdict_a.go_i),
    .verdict_replay_i   (u_read_cmp.u_verdict_a.replay_i),
    .verdict_retried_i  (u_read_cmp.u_verdict_a.retried_i),
    .verdict_live_i     (u_read_cmp.u_verdict_a.live_i),
    .verdict_probation_i(u_read_cmp.u_verdict_a.probation_i),
    .verdict_good_i     (u_read_cmp.u_verdict_a.good_i),
    .*
);
