rtl/replicator/qtm_repl_pkg.sv
rtl/replicator/qtm_repl_writer.sv
rtl/replicator/qtm_replicator.sv
