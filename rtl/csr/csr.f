rtl/csr/qtm_reg_pkg.sv
rtl/csr/qtm_rdv_regs_if.sv
rtl/csr/qtm_csr_bus_if.sv
rtl/csr/qtm_csr_events.sv
rtl/csr/qtm_csr_local.sv
rtl/csr/qtm_csr_apb.sv
rtl/csr/qtm_csr_cfg.sv
rtl/csr/qtm_csr_cmd.sv
rtl/csr/qtm_csr_acc.sv
rtl/csr/qtm_csr_evt_regs.sv
rtl/csr/qtm_csr.sv
