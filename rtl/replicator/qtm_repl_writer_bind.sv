// Replicator writer checker binding

bind qtm_repl_writer qtm_repl_writer_checker u_writer_checker (.*);
