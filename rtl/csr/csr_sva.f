rtl/csr/qtm_csr_checker.sv
rtl/csr/qtm_csr_bind.sv
rtl/csr/qtm_csr_apb_checker.sv
rtl/csr/qtm_csr_apb_bind.sv
rtl/csr/qtm_csr_known_bind.sv
