faultsim/qtm_fabric_path_dump.sv
