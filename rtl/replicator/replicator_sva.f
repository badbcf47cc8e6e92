rtl/replicator/qtm_replicator_checker.sv
rtl/replicator/qtm_replicator_bind.sv
rtl/replicator/qtm_repl_writer_checker.sv
rtl/replicator/qtm_repl_writer_bind.sv
rtl/replicator/qtm_replicator_proof_checker.sv
rtl/replicator/qtm_replicator_known_bind.sv
