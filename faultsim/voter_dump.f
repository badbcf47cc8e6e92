faultsim/qtm_voter_port_dump.sv
