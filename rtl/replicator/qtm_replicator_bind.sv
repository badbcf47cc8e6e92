// Replicator checker binding

bind qtm_replicator qtm_replicator_checker u_checker (.*);
