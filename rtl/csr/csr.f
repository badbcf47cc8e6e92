rtl/csr/qtm_reg_pkg.sv
rtl/csr/qtm_rdv_regs_if.sv
rtl/csr/qtm_csr_events.sv
rtl/csr/qtm_csr_local.sv
rtl/csr/qtm_csr.sv
